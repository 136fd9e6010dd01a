#!/usr/bin/env python3
"""Merge the coverage data of the last test run and check it against the targets."""
import os
import re
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.environ.get("BUILD", "build")
TB_ROOT = os.path.join(BUILD, "tb")
OUT = os.path.join(BUILD, "coverage")
TEST_LIST = os.environ.get("TEST_LIST", "dv/tests/testlist.txt")
KNOWN_LIST = "dv/tests/known_issues.txt"
EXCLUSIONS = "dv/coverage/exclusions.txt"
TARGET = 90.0

# keys of a data file record: \001 starts a field, \002 ends its name
RECORD = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
COVER_MACRO = re.compile(r"`CU_COVER\(\s*(\w+)")


class CoverageError(Exception):
    pass


def read_tests():
    tests = []
    with open(TEST_LIST) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                tests.append(line.split()[0])
    return tests


def read_known():
    known = {}
    if os.path.exists(KNOWN_LIST):
        with open(KNOWN_LIST) as handle:
            for line in handle:
                fields = line.split(None, 1)
                if fields and not fields[0].startswith("#"):
                    known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    return known


def passed(name):
    log = os.path.join(TB_ROOT, "tests", name + ".log")
    if not os.path.exists(log):
        raise CoverageError(f"no log of test {name}; run the tests with COVERAGE=1 first")
    with open(log, errors="replace") as handle:
        text = handle.read()
    return re.search(r"^TEST PASSED", text, re.M) and re.search(r"^exit 0$", text, re.M)


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"{' '.join(command[:2])} failed:\n{result.stdout}{result.stderr}")


def read_data(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = RECORD.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: record not understood")
            fields = dict(FIELD.findall(match.group(1)))
            for name in ("f", "l", "t"):
                if name not in fields:
                    raise CoverageError(f"{path}:{number}: record without field {name}")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span_lines(point):
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions():
    # file, then a line, a range or a cover point name, then the reason
    entries = []
    if not os.path.exists(EXCLUSIONS):
        return entries
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                raise CoverageError(f"{EXCLUSIONS}:{number}: file, place and reason wanted")
            path, place, reason = fields
            if not os.path.exists(path):
                raise CoverageError(f"{EXCLUSIONS}:{number}: no file {path}")
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", place)
            if match:
                first = int(match.group(1))
                last = int(match.group(2) or first)
                with open(path) as source:
                    length = sum(1 for _ in source)
                if first > last or last > length:
                    raise CoverageError(f"{EXCLUSIONS}:{number}: lines {place} not in {path}")
                entries.append({"file": path, "lines": (first, last), "name": None,
                                "reason": reason, "where": number, "used": 0})
            else:
                entries.append({"file": path, "lines": None, "name": place,
                                "reason": reason, "where": number, "used": 0})
    return entries


def unit_of(path):
    parts = path.split("/")
    if parts[0] != "rtl":
        return "testbench"
    return parts[1] if len(parts) > 2 else "top"


def cover_name(point):
    if point["t"] == "user":
        # a specialized module (cu_csr__Pz1) counts as its source module
        module = re.sub(r"__\w+$", "", point.get("page", "").split("/")[-1])
        return f"{module}.{point.get('o', '')}"
    return point.get("h", "").replace("__vlAnonCG_", "")


def measure(points, exclusions):
    lines = {}
    branches = {}
    covers = {}
    for point in points:
        path = point["f"]
        kind = point["t"]
        if kind in ("line", "branch") and path.startswith("rtl/"):
            ranges = [entry for entry in exclusions if entry["file"] == path and entry["lines"]]
            # instances and builds of one source point are merged
            for line in span_lines(point):
                inside = [entry for entry in ranges
                          if entry["lines"][0] <= line <= entry["lines"][1]]
                for entry in inside:
                    entry["used"] += 1
                if not inside:
                    lines[(path, line)] = lines.get((path, line), 0) + point["count"]
            start = int(point["l"])
            inside = [entry for entry in ranges if entry["lines"][0] <= start <= entry["lines"][1]]
            if kind == "branch" and not inside:
                key = (path, point["l"], point.get("n"), point.get("o"))
                branches[key] = branches.get(key, 0) + point["count"]
        elif kind in ("user", "covergroup"):
            name = cover_name(point)
            excluded = [entry for entry in exclusions
                        if entry["file"] == path and entry["name"] == name]
            for entry in excluded:
                entry["used"] += 1
            if excluded:
                continue
            key = (path, name)
            covers[key] = covers.get(key, 0) + point["count"]
    return lines, branches, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def declared_covers():
    # every CU_COVER in the sources must show up in the data
    names = set()
    for folder in ("rtl", "dv/tb"):
        for base, _, files in os.walk(folder):
            for file in files:
                if not file.endswith((".sv", ".svh")):
                    continue
                path = os.path.join(base, file)
                with open(path) as handle:
                    text = handle.read()
                module = re.search(r"^\s*module\s+(\w+)", text, re.M)
                for name in COVER_MACRO.findall(text):
                    if module and name != "__name":
                        names.add((path, f"{module.group(1)}.{name}"))
    return names


def main():
    os.chdir(ROOT)
    os.makedirs(OUT, exist_ok=True)
    tests = read_tests()
    known = read_known()
    data = []
    skipped = []
    for name in tests:
        if passed(name):
            path = os.path.join(TB_ROOT, "coverage", name + ".dat")
            if not os.path.exists(path):
                raise CoverageError(f"no coverage data of test {name}; run the tests with COVERAGE=1")
            data.append(path)
        else:
            skipped.append(name)
    if not data:
        raise CoverageError("no coverage data")

    merged = os.path.join(OUT, "merged.dat")
    run(["verilator_coverage", "--write", merged] + data)
    run(["verilator_coverage", "--annotate", os.path.join(OUT, "annotated"), "--annotate-all",
         "--annotate-points", merged])
    exclusions = read_exclusions()
    lines, branches, covers = measure(read_data(merged), exclusions)
    for entry in exclusions:
        if not entry["used"]:
            raise CoverageError(f"{EXCLUSIONS}:{entry['where']}: excludes nothing, check the place")

    for key in declared_covers():
        covers.setdefault(key, None)

    # per unit and in all
    table = defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    for (path, _), count in lines.items():
        row = table[unit_of(path)]
        row[0] += count > 0
        row[1] += 1
    for (path, *_), count in branches.items():
        row = table[unit_of(path)]
        row[2] += count > 0
        row[3] += 1
    for (path, _), count in covers.items():
        row = table[unit_of(path)]
        row[4] += bool(count)
        row[5] += 1
    total = [sum(row[index] for row in table.values()) for index in range(6)]

    report = []
    report.append(f"coverage of {len(data)} passing tests; not counted, failed: "
                  f"{' '.join(skipped) if skipped else 'none'}")
    report.append(f"{'unit':12} {'lines':>20} {'branches':>20} {'cover points':>14}")
    for unit in sorted(table) + ["all"]:
        row = total if unit == "all" else table[unit]
        report.append(f"{unit:12} {percent(row[0], row[1]):6.1f}% {row[0]:5}/{row[1]:<5}"
                      f" {percent(row[2], row[3]):6.1f}% {row[2]:5}/{row[3]:<5}"
                      f" {row[4]:6}/{row[5]:<6}")

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        per_file[path][0] += count > 0
        per_file[path][1] += 1
    for (path, *_), count in branches.items():
        per_file[path][2] += count > 0
        per_file[path][3] += 1
    with open(os.path.join(OUT, "files.txt"), "w") as handle:
        for path in sorted(per_file):
            row = per_file[path]
            handle.write(f"{path:40} lines {percent(row[0], row[1]):5.1f}% {row[0]}/{row[1]}"
                         f"  branches {percent(row[2], row[3]):5.1f}% {row[2]}/{row[3]}\n")
        handle.write("\nuncovered lines\n")
        for path, line in sorted(key for key, count in lines.items() if count == 0):
            handle.write(f"{path}:{line}\n")
        handle.write("\nuncovered branches\n")
        for path, line, column, comment in sorted(
                (key for key, count in branches.items() if count == 0),
                key=lambda key: (key[0], int(key[1]), int(key[2] or 0))):
            handle.write(f"{path}:{line}:{column} {comment}\n")

    misses = []
    if percent(total[0], total[1]) < TARGET:
        misses.append(("coverage_lines",
                       f"line coverage {percent(total[0], total[1]):.1f}% below {TARGET:.0f}%"))
    if percent(total[2], total[3]) < TARGET:
        misses.append(("coverage_branches",
                       f"branch coverage {percent(total[2], total[3]):.1f}% below {TARGET:.0f}%"))
    report.append("")
    for (path, name), count in sorted(covers.items(), key=lambda item: item[0][1]):
        if count is None:
            state = "not in the data"
        else:
            state = f"hit {count}" if count else "not hit"
        report.append(f"cover {name:56} {state}")
        if not count:
            misses.append((f"cover_{name}", f"cover point {name} {state}"))
    for entry in exclusions:
        report.append(f"excluded {entry['file']} {entry['name'] or '%d-%d' % entry['lines']}: "
                      f"{entry['used']} points")

    report.append("")
    unlisted = 0
    for name, text in misses:
        if name in known:
            report.append(f"missed {name}: {text} (known issue: {known[name]})")
        else:
            report.append(f"missed {name}: {text}, not in {KNOWN_LIST}")
            unlisted += 1
    report.append(f"lines {percent(total[0], total[1]):.1f}% branches "
                  f"{percent(total[2], total[3]):.1f}% (target {TARGET:.0f}%), cover points "
                  f"{total[4]} of {total[5]} hit, {len(misses)} missed, {unlisted} not listed")
    text = "\n".join(report)
    print(text)
    with open(os.path.join(OUT, "report.txt"), "w") as handle:
        handle.write(text + "\n")
    return 1 if unlisted else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
