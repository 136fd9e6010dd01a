#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/table.tsv."""
import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "ci"]
# CPU limit of the structural pass of "prove", before eqy takes over
EQUIV_CPU_SECONDS = 1800

# fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"'0", "'1"),
    (r" > ", " >= "),
    (r" < ", " <= "),
]

CONTROL = re.compile(
    r"valid|ready|fire|stall|flush|squash|state|ptr|full|empty|hold|busy|count|wrap|head|tail|grant|hit")


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: malformed row: {line.strip()}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def candidates(unit_dir):
    """Candidate lines of a unit: a folder under rtl/, or some files of one (folder/prefix*)."""
    found = []
    folder, _, prefix = unit_dir.partition("/")
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl", folder))):
        if not name.endswith(".sv") or name.endswith("_pkg.sv") or not name.startswith(prefix):
            continue
        rel = os.path.join("rtl", folder, name)
        with open(os.path.join(ROOT, rel)) as handle:
            lines = handle.read().split("\n")
        depth = 0
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0]
            # assertions and covers, with their continuation lines, are not design
            if depth > 0 or re.match(r"\s*`CU_", code):
                depth += code.count("(") - code.count(")")
                depth = max(depth, 0)
                continue
            if not code.strip() or re.match(r"\s*for\s*\(", code):
                continue
            if re.match(r"\s*(input|output|logic|localparam|parameter|import|module|typedef)\b", code):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                found.append((rel, number, kind))
    return found


def shuf(items, count):
    if not items:
        return []
    text = "\n".join(f"{rel}\t{number}\t{kind}" for rel, number, kind in items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count)], input=text, capture_output=True,
                         text=True, check=True).stdout
    return [tuple(line.split("\t")) for line in out.strip().split("\n") if line]


def mutate(text):
    code = text.split("//")[0]
    applicable = [(p, r) for p, r in OPERATORS if re.search(p, code)]
    listing = "\n".join(str(i) for i in range(len(applicable))) + "\n"
    pick = int(subprocess.run(["shuf", "-n", "1"], input=listing, capture_output=True,
                              text=True, check=True).stdout)
    pattern, replacement = applicable[pick]
    return re.sub(pattern, replacement, code, count=1) + text[len(code):]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for spec in args.units:
        unit, count, test = spec.split(":")
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        unit = unit.split("/")[-1].replace(".sv", "").replace("cu_", "")
        control = [c for c in pool if c[2] == "control"]
        data = [c for c in pool if c[2] == "data"]
        half = int(count) // 2
        for rel, number, kind in shuf(control, int(count) - half) + shuf(data, half):
            with open(os.path.join(ROOT, rel)) as handle:
                old = handle.read().split("\n")[int(number) - 1]
            new_rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": rel,
                             "line": number, "old": old.strip(), "new": mutate(old).strip(),
                             "test": test, "ci": "no"})
            next_id += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
            handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print(f"mutants: drew {len(new_rows)} rows")


def mutated_text(path, row):
    """The file's text with the row applied, or None when its line is gone."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    return "\n".join(lines)


def run_row(row, work, keep):
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    text = mutated_text(path, row)
    if text is None:
        return "gone"
    with open(path, "w") as handle:
        handle.write(text)
    env = dict(os.environ, BUILD=os.path.join(copy, "build"), TESTS=row["test"])
    result = subprocess.run(["dv/run_tests.sh"], cwd=copy, env=env, capture_output=True, text=True)
    log = result.stdout + result.stderr
    if not keep:
        shutil.rmtree(copy, ignore_errors=True)
    if re.search(r"build \S+ failed|no simulation binary", log):
        return "no build"
    if not re.search(r"^" + re.escape(row["test"]) + r"\s", log, re.M):
        return "not run"
    return "killed" if result.returncode != 0 else "survived"


def run(args):
    rows = [r for r in read_table() if args.all or r["ci"] in ("yes", "waived")]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if args.test:
        rows = [dict(r, test=args.test) for r in rows]
    if not rows:
        sys.exit("mutants: no rows to run")
    work = os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutants")
    workers = max(1, (os.cpu_count() or 2) // 2)

    # rows proved equivalent are proved again with "prove ID", which takes minutes
    def outcome_of(row):
        return "proved" if row["test"] == "eqy" else run_row(row, work, args.keep)

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        outcomes = list(pool.map(outcome_of, rows))
    waived = {r["id"] for r in rows if r["ci"] == "waived"}
    counts = {}
    for row, outcome in zip(rows, outcomes):
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"{row['id']:4} {row['unit']:7} {outcome:9} {row['test']}")
    settled = ("killed", "proved")
    survivors = [r["id"] for r, o in zip(rows, outcomes) if o not in settled and r["id"] not in waived]
    print("mutants: " + ", ".join(f"{n} {k}" for k, n in sorted(counts.items())))
    skipped = sum(1 for r, o in zip(rows, outcomes) if o not in settled and r["id"] in waived)
    print(f"{len(rows) - len(survivors) - skipped} passed, {len(survivors)} failed, {skipped} skipped")
    sys.exit(1 if survivors else 0)


def relocate(args):
    """Follow rows whose line moved: the same text found exactly once elsewhere in the file."""
    with open(TABLE) as handle:
        text = handle.read().split("\n")
    moved = gone = 0
    for number, line in enumerate(text):
        if line.startswith("#") or not line.strip():
            continue
        row = dict(zip(COLUMNS, line.split("\t")))
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = [entry.strip() for entry in handle.read().split("\n")]
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index] == row["old"]:
            continue
        hits = [i + 1 for i, entry in enumerate(lines) if entry == row["old"]]
        if len(hits) == 1:
            row["line"] = str(hits[0])
            text[number] = "\t".join(row[c] for c in COLUMNS)
            moved += 1
            print(f"{row['id']} moved to line {hits[0]}")
        else:
            gone += 1
            print(f"{row['id']} line gone ({len(hits)} matches)")
    with open(TABLE, "w") as handle:
        handle.write("\n".join(text))
    print(f"mutants: {moved} rows moved, {gone} gone")


def prove(args):
    """Equivalence proof of one row, for a mutant no test can tell apart."""
    row = next((r for r in read_table() if r["id"] == args.id), None)
    if row is None:
        sys.exit(f"mutants: no row {args.id}")
    work = os.path.join(ROOT, os.environ.get("BUILD", "build"), "eqy", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    text = mutated_text(os.path.join(ROOT, row["file"]), row)
    if text is None:
        sys.exit(f"mutants: {row['id']} line gone")
    top = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(work, "gold.sv"))
    with open(os.path.join(work, "gate.sv"), "w") as handle:
        handle.write(text)
    with open(os.path.join(ROOT, "rtl", "cu_ifu.f")) as handle:
        sources = [os.path.join(ROOT, line.strip()) for line in handle
                   if line.strip() and not line.startswith("//") and line.strip() != row["file"]]
    common = " ".join(sources)
    include = os.path.join(ROOT, "rtl", "include")
    env = dict(os.environ, TMPDIR="/tmp")

    # Yosys' equivalence passes come first. They match the registers of the two
    # copies by name and prove every matched signal from one cycle's logic, with
    # the matched state assumed equal. A change that elaborates to the same
    # netlist is settled here, where eqy can leave the partitions of a wide cone
    # undecided. Everything else goes on to eqy.
    def cpu_limit():
        resource.setrlimit(resource.RLIMIT_CPU, (EQUIV_CPU_SECONDS, EQUIV_CPU_SECONDS))

    def yosys(name, script):
        with open(os.path.join(work, f"{name}.ys"), "w") as handle:
            handle.write("\n".join(script) + "\n")
        return subprocess.run(["yosys", "-q", "-l", f"{name}.log", f"{name}.ys"], cwd=work,
                              capture_output=True, text=True, env=env,
                              preexec_fn=cpu_limit).returncode == 0

    # Each copy is elaborated in a run of its own and read back as RTLIL. With
    # both in one run, equiv_simple had not begun its proofs of M36 after ten
    # minutes of CPU, for a reason we did not find.
    elaborated = all(yosys(f"{side}_elab", [
        f"read_slang -DCU_SYNTHESIS -I{include} {common} {side}.sv --top {top}",
        f"prep -top {top}", "flatten", "opt_clean", f"write_rtlil {side}.il"])
        for side in ("gold", "gate"))
    script = []
    for side in ("gold", "gate"):
        script += [f"read_rtlil {side}.il", f"rename {top} {side}", f"design -stash {side}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "async2sync", "equiv_make gold gate equiv", "hierarchy -top equiv",
               "equiv_struct -icells", "equiv_simple", "equiv_induct", "equiv_status -assert"]
    settled = elaborated and yosys("equiv", script)
    if settled:
        with open(os.path.join(work, "equiv.log")) as handle:
            settled = "Equivalence successfully proven!" in handle.read()
    if settled:
        print(f"{row['id']} proved equivalent (yosys equiv_simple and equiv_induct, top {top})")
        sys.exit(0)

    design = {}
    for side in ("gold", "gate"):
        design[side] = (f"read_slang -DCU_SYNTHESIS -I{include} {common} {side}.sv --top {top}\n"
                        f"prep -top {top}\nasync2sync\n")
    with open(os.path.join(work, "proof.eqy"), "w") as handle:
        handle.write(f"[gold]\n{design['gold']}\n[gate]\n{design['gate']}\n"
                     "[strategy fast]\nuse sat\ndepth 5\ntimeout 120\n\n"
                     "[strategy deep]\nuse sby\ndepth 5\nengine abc pdr\n")
    jobs = os.environ.get("EQY_JOBS", str(os.cpu_count() or 2))
    result = subprocess.run(["eqy", "-f", "proof.eqy", "-j", jobs], cwd=work,
                            capture_output=True, text=True, env=env)
    proved = "Successfully proved designs equivalent" in result.stdout
    print(f"{row['id']} {'proved equivalent' if proved else 'not proved'} (eqy, top {top})")
    sys.exit(0 if proved else 1)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+",
                             help="unit:count:test, where unit is a folder of rtl/ or folder/file-prefix")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--all", action="store_true", help="rows not yet in CI too")
    run_parser.add_argument("--keep", action="store_true")
    run_parser.add_argument("--test", help="try the rows against another test")
    run_parser.add_argument("only", nargs="*")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("id")
    sub.add_parser("relocate")
    args = parser.parse_args()
    {"draw": draw, "run": run, "prove": prove, "relocate": relocate}[args.command](args)


if __name__ == "__main__":
    main()
