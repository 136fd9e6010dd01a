#!/usr/bin/env python3
"""Draw, run and prove the one-line RTL mutants listed in dv/mutants/table.tsv."""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "ci"]
# CPU limit of the structural pass of a proof, before eqy takes over
EQUIV_CPU_SECONDS = 1800
# wall-clock limit of one proof, after which the row is not proved
PROOF_SECONDS = 2400
MAX_WAIVED = 2
# steps from reset searched for a difference when a sequential proof fails
SEARCH_DEPTH = 20
OUTCOMES = ["killed", "proved", "survived (waived)", "survived", "not proved", "not built",
            "not run", "line gone"]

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


def same_statement(line, text):
    """A line holds a row's text when they differ at most in spacing (Verible realigns)."""
    return line.split() == text.split()


def mutated_text(path, row):
    """The file's text with the row applied, or None when its line is gone."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or not same_statement(lines[index], row["old"]):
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
        return "line gone", ""
    with open(path, "w") as handle:
        handle.write(text)
    env = dict(os.environ, BUILD=os.path.join(copy, "build"), TESTS=row["test"])
    result = subprocess.run(["dv/run_tests.sh"], cwd=copy, env=env, capture_output=True, text=True)
    log = result.stdout + result.stderr
    if not keep:
        shutil.rmtree(copy, ignore_errors=True)
    if re.search(r"build \S+ failed|no simulation binary", log):
        return "not built", ""
    if not re.search(r"^" + re.escape(row["test"]) + r"\s", log, re.M):
        return "not run", ""
    return ("killed" if result.returncode != 0 else "survived"), ""


def run(args):
    table = read_table()
    waived_rows = [r["id"] for r in table if r["ci"] == "waived"]
    rows = [r for r in table if args.all or r["ci"] in ("yes", "waived")]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if args.test:
        rows = [dict(r, test=args.test) for r in rows]
    if not rows:
        sys.exit("mutants: no rows to run")
    build = os.path.join(ROOT, os.environ.get("BUILD", "build"))
    work = os.path.join(build, "mutants")
    cores = os.cpu_count() or 2
    jobs = int(os.environ.get("EQY_JOBS", max(1, min(4, cores // 4))))

    def timed(function, *arguments):
        start = time.monotonic()
        try:
            outcome, detail = function(*arguments)
        except Exception as error:
            outcome = "not proved" if function is prove_row else "not run"
            detail = f"crash: {error!r}"
        return outcome, detail, time.monotonic() - start

    # Proofs start first and run beside the tests, since they take longest.
    proof_pool = concurrent.futures.ThreadPoolExecutor(max_workers=2)
    test_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, cores // 2))
    futures = {}
    for row in rows:
        if row["test"] == "proof":
            futures[row["id"]] = proof_pool.submit(timed, prove_row, row, build, jobs,
                                                   args.proof_seconds)
    for row in rows:
        if row["test"] != "proof":
            futures[row["id"]] = test_pool.submit(timed, run_row, row, work, args.keep)
    results = [futures[row["id"]].result() for row in rows]
    proof_pool.shutdown()
    test_pool.shutdown()

    # one line a row: id, unit, outcome, test, seconds, detail (tab separated)
    counts = {outcome: 0 for outcome in OUTCOMES}
    failed = []
    for row, (outcome, detail, seconds) in zip(rows, results):
        if outcome == "survived" and row["ci"] == "waived":
            outcome = "survived (waived)"
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome not in ("killed", "proved", "survived (waived)"):
            failed.append(f"{row['id']} {outcome}")
        print("\t".join([row["id"], row["unit"], outcome, row["test"], f"{seconds:.0f}s", detail]))
    print("mutants: " + ", ".join(f"{n} {k}" for k, n in counts.items()))
    print(f"mutants: {len(waived_rows)} waived rows in the table ({', '.join(waived_rows) or 'none'}),"
          f" at most {MAX_WAIVED}")
    if len(waived_rows) > MAX_WAIVED:
        failed.append(f"{len(waived_rows)} waived rows")
    print("mutants: " + ("FAIL: " + ", ".join(failed) if failed else "pass"))
    sys.exit(1 if failed else 0)


def relocate(args):
    """Follow rows whose line moved: the same statement found exactly once elsewhere in the file."""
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
        if index < len(lines) and same_statement(lines[index], row["old"]):
            continue
        hits = [i + 1 for i, entry in enumerate(lines) if same_statement(entry, row["old"])]
        # a statement that repeats is followed only by its exact spacing
        if len(hits) > 1:
            hits = [i for i in hits if lines[i - 1] == row["old"].strip()]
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


def call(command, cwd, deadline, log, env, cpu_seconds=None):
    """Run a command into a log until it ends or the deadline passes (then None)."""
    # The CPU limit goes through the shell, because preexec_fn is not safe in
    # the threads of "run".
    if cpu_seconds:
        command = ["sh", "-c", f'ulimit -t {cpu_seconds} && exec "$0" "$@"'] + command
    with open(os.path.join(cwd, log), "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=max(1.0, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            pass
        # sby and eqy stop their solvers on SIGTERM, which may sit in groups of their own
        os.killpg(process.pid, signal.SIGTERM)
        try:
            process.wait(timeout=60)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
        return None


def read_text(path):
    if not os.path.exists(path):
        return ""
    with open(path) as handle:
        return handle.read()


def prove_row(row, build, jobs, seconds):
    """Prove a row equivalent to the RTL: returns ("proved" or "not proved", how)."""
    deadline = time.monotonic() + seconds
    work = os.path.abspath(os.path.join(build, "proofs", row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    text = mutated_text(os.path.join(ROOT, row["file"]), row)
    if text is None:
        return "not proved", "line gone"
    # a row with a harness of its own under dv/formal/mutants runs that instead
    harness = os.path.join(ROOT, "dv", "formal", "mutants", row["id"].lower(), "run.sh")
    if os.path.exists(harness):
        env = dict(os.environ, TMPDIR="/tmp", BUILD=work, FORMAL_TIMEOUT=str(seconds))
        code = call([harness], ROOT, deadline, os.path.join(work, "harness.out"), env)
        log = read_text(os.path.join(work, "harness.out"))
        if code is None:
            return "not proved", f"time-out after {seconds} s in {harness[len(ROOT) + 1:]}"
        if code == 0 and f"{row['id']} proved equivalent" in log:
            return "proved", f"own harness, {log.strip().splitlines()[-1]}"
        return "not proved", f"own harness returned {code}"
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

    def yosys(name, script):
        with open(os.path.join(work, f"{name}.ys"), "w") as handle:
            handle.write("\n".join(script) + "\n")
        return call(["yosys", "-q", "-l", f"{name}.yosys.log", f"{name}.ys"], work, deadline,
                    f"{name}.out", env, EQUIV_CPU_SECONDS)

    def timed_out():
        return time.monotonic() >= deadline

    # Each copy is elaborated in a run of its own and read back as RTLIL. With
    # both in one run, equiv_simple had not begun its proofs of M36 after ten
    # minutes of CPU, for a reason we did not find.
    for side in ("gold", "gate"):
        code = yosys(f"{side}_elab", [
            f"read_slang -DCU_SYNTHESIS -I{include} {common} {side}.sv --top {top}",
            f"prep -top {top}", "flatten", "opt_clean", f"write_rtlil {side}.il"])
        if code != 0:
            return "not proved", (f"time-out after {seconds} s in elaboration" if code is None
                                  else f"{side} elaboration failed")

    if row["id"] in SEQUENTIAL:
        return prove_sequential(row["id"], top, work, deadline, env, yosys)

    # Yosys' equivalence passes come first. They match the registers of the two
    # copies by name and prove every matched signal from one cycle's logic, with
    # the matched state assumed equal. A change that elaborates to the same
    # netlist is settled here, where eqy can leave the partitions of a wide cone
    # undecided. Everything else goes on to eqy.
    script = []
    for side in ("gold", "gate"):
        script += [f"read_rtlil {side}.il", f"rename {top} {side}", f"design -stash {side}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "async2sync", "equiv_make gold gate equiv", "hierarchy -top equiv",
               "equiv_struct -icells", "equiv_simple", "equiv_induct", "equiv_status -assert"]
    code = yosys("equiv", script)
    if code == 0 and "Equivalence successfully proven!" in read_text(
            os.path.join(work, "equiv.yosys.log")):
        return "proved", f"yosys equiv_simple and equiv_induct, {top}"
    if timed_out():
        return "not proved", f"time-out after {seconds} s in yosys equiv"

    design = {}
    for side in ("gold", "gate"):
        design[side] = (f"read_slang -DCU_SYNTHESIS -I{include} {common} "
                        f"{os.path.join(work, side + '.sv')} --top {top}\n"
                        f"prep -top {top}\nasync2sync\n")
    with open(os.path.join(work, "proof.eqy"), "w") as handle:
        handle.write(f"[gold]\n{design['gold']}\n[gate]\n{design['gate']}\n"
                     "[strategy fast]\nuse sat\ndepth 5\ntimeout 120\n\n"
                     "[strategy deep]\nuse sby\ndepth 5\nengine abc pdr\n")
    code = call(["eqy", "-f", "proof.eqy", "-j", str(jobs)], work, deadline, "eqy.out", env)
    log = read_text(os.path.join(work, "eqy.out"))
    if code is None:
        return "not proved", f"time-out after {seconds} s in eqy"
    if code == 0 and "Successfully proved designs equivalent" in log:
        return "proved", f"eqy sat and abc pdr, {top}"
    return "not proved", f"eqy returned {code}"


# Rows proved by a sequential miter from reset instead of Yosys' equivalence
# passes and eqy. Their registers differ between the copies in some states,
# or the copies agree only under a rule of the module's environment. Each
# entry gives the registers left out of the state match, the environment's
# rules (assumptions, exactly as a port specification states them) and the
# invariant that stands in for the match (assertions, proved with the rest).
def ring_proof(width):
    slots = width["gold_recent_valid_q"]
    line_bits = width["gold_recent_line_q"] // slots
    bits = max(1, (slots - 1).bit_length())
    rules = [
        "// the cache never takes a probe in an invalidation cycle",
        "always @* assume (!(in_inval_fire_i && gold_probe_valid_o && in_probe_ready_i));",
    ]
    invariant = [
        "// the gate's ring is the gold ring turned by the distance between the pointers",
        f"wire [{bits - 1}:0] ring_shift = gate_recent_next_q - gold_recent_next_q;",
        "// reset leaves the pointers equal and a full squash one slot apart",
        f"always @* assert (ring_shift == {bits}'d0 || ring_shift == {bits}'d{slots - 1});",
        "genvar slot;",
        f"for (slot = 0; slot < {slots}; slot = slot + 1) begin : ring",
        f"  wire [{bits - 1}:0] turned = slot + ring_shift;",
        "  always @* begin",
        "    assert (gate_recent_valid_q[turned] == gold_recent_valid_q[slot]);",
        "    assert (!gold_recent_valid_q[slot] ||",
        f"            gate_recent_line_q[turned*{line_bits} +: {line_bits}] ==",
        f"            gold_recent_line_q[slot*{line_bits} +: {line_bits}]);",
        "  end",
        "end",
    ]
    return {"free": ["recent_next_q", "recent_valid_q", "recent_line_q"], "rules": rules,
            "invariant": invariant}


def walker_proof(width):
    rules = [
        "// a walk response only while a walk is outstanding, the handshake cycle included,",
        "// and none in reset, which the walker shares",
        "reg walk_open_q = 1'b0;",
        "wire walk_open = walk_open_q && in_rst_ni;",
        "wire walk_accepted = gold_ptw_req_valid_o && in_ptw_req_ready_i;",
        "always @(posedge in_clk_i) walk_open_q <= !in_ptw_resp_valid_i && (walk_open || walk_accepted);",
        "always @* assume (!in_ptw_resp_valid_i || walk_open || walk_accepted);",
    ]
    invariant = ["always @* assert (walk_open == gold_walk_wait_q);"]
    return {"free": [], "rules": rules, "invariant": invariant}


def idle_flag_proof(width):
    invariant = [
        "// the walk flags differ only while no walk is in flight",
        "always @* assert (gold_walk_owned_q == gate_walk_owned_q ||",
        "                  (!gold_walk_req_q && !gold_walk_wait_q));",
    ]
    return {"free": ["walk_owned_q"], "rules": [], "invariant": invariant}


SEQUENTIAL = {"M15": walker_proof, "M17": idle_flag_proof, "M50": ring_proof}


def prove_sequential(row_id, top, work, deadline, env, yosys):
    # Both copies keep every register as an output next to the real outputs, so
    # the harness can match the state and state the invariant.
    code = yosys("miter", [
        "read_rtlil gold.il", f"rename {top} gold", "design -stash gold",
        "read_rtlil gate.il", f"rename {top} gate", "design -stash gate",
        "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
        "opt_expr -mux_undef gold gate", "opt_clean gold gate", "expose -dff gold gate",
        "async2sync", "miter -equiv -flatten -make_outputs gold gate miter",
        "hierarchy -top miter", "opt_clean", "write_rtlil miter.il"])
    if code != 0:
        return "not proved", "time-out in the miter" if code is None else "miter failed"
    ports = re.findall(r"^\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$",
                       read_text(os.path.join(work, "miter.il")), re.M)
    width = {name: int(bits or 1) for bits, _, name in ports}
    spec = SEQUENTIAL[row_id](width)
    inputs = [name for _, direction, name in ports if direction == "input"]
    matched = [name[5:] for _, direction, name in ports
               if direction == "output" and name.startswith("gold_")]
    # registers by their reset (an $adff has one), from the cells' Q wires
    registers = {}
    for kind, body in re.findall(r"^\s*cell \$(\w+) \S+\n(.*?)^\s*end$",
                                 read_text(os.path.join(work, "gold.il")), re.M | re.S):
        output = re.search(r"^\s*connect \\Q .*?\\(\w+)", body, re.M)
        if output and "dff" in kind:
            registers.setdefault(output.group(1), set()).add(kind.startswith("a"))
    unreset = [name for name in matched if registers.get(name) == {False}]
    missing = [name for name in spec["free"] if name not in registers]
    if not registers or missing:
        return "not proved", "no register " + " ".join(missing)

    harness = [f"module harness ({', '.join(inputs)});"]
    harness += [f"  input [{width[name] - 1}:0] {name};" for name in inputs]
    harness += [f"  wire [{width[name] - 1}:0] {name};" for _, direction, name in ports
                if direction == "output"]
    harness.append("  miter copies (" + ", ".join(f".{name}({name})" for _, _, name in ports) + ");")
    harness += ["", "  // registers without reset power up alike, and reset is asserted first",
                "  reg first_q = 1'b1;", "  always @(posedge in_clk_i) first_q <= 1'b0;",
                "  always @* if (first_q) begin", "    assume (!in_rst_ni);"]
    harness += [f"    assume (gold_{name} == gate_{name});" for name in unreset]
    harness += ["  end", ""]
    harness += ["  " + line for line in spec["rules"]] + [""]
    harness.append("  always @* begin")
    harness += [f"    assert (gold_{name} == gate_{name});" for name in matched
                if name not in spec["free"]]
    harness += ["  end", ""]
    harness += ["  " + line for line in spec["invariant"]]
    harness.append("endmodule")
    with open(os.path.join(work, "harness.sv"), "w") as handle:
        handle.write("\n".join(harness) + "\n")

    # Every assertion, the invariant included, is proved by 1-induction. When
    # that fails, a bounded search from reset tells a real difference apart
    # from an invariant that is too weak.
    files = "[script]\nread_rtlil miter.il\nread_verilog -formal -sv harness.sv\n" \
            "prep -top harness\n\n[files]\nmiter.il\nharness.sv\n"
    for name, mode, depth in (("proof", "prove", 1), ("search", "bmc", SEARCH_DEPTH)):
        with open(os.path.join(work, f"{name}.sby"), "w") as handle:
            handle.write(f"[options]\nmode {mode}\ndepth {depth}\n\n"
                         f"[engines]\nsmtbmc bitwuzla\n\n{files}")
    code = call(["sby", "-f", "proof.sby"], work, deadline, "proof.out", env)
    if code is None:
        return "not proved", "time-out in sby"
    status = read_text(os.path.join(work, "proof", "status")).split()
    if code == 0 and status[:1] == ["PASS"]:
        return "proved", f"sequential miter from reset, 1-induction, {top}"
    if "Assumptions are unsatisfiable" in read_text(os.path.join(work, "proof.out")):
        return "not proved", "assumptions unsatisfiable"
    if status[:1] not in (["FAIL"], ["UNKNOWN"]):
        return "not proved", f"sby {' '.join(status[:1]) or 'returned ' + str(code)}"
    code = call(["sby", "-f", "search.sby"], work, deadline, "search.out", env)
    if code is None:
        return "not proved", "not inductive, time-out in the search from reset"
    step = re.search(r"failed assertion .* step (\d+)", read_text(os.path.join(work, "search.out")))
    if step:
        return "not proved", f"copies differ in step {step.group(1)} from reset"
    return "not proved", f"not inductive, no difference in {SEARCH_DEPTH} steps from reset"


def prove(args):
    """Equivalence proof of one row, for a mutant no test can tell apart."""
    row = next((r for r in read_table() if r["id"] == args.id), None)
    if row is None:
        sys.exit(f"mutants: no row {args.id}")
    jobs = int(os.environ.get("EQY_JOBS", min(4, os.cpu_count() or 2)))
    build = os.path.join(ROOT, os.environ.get("BUILD", "build"))
    start = time.monotonic()
    outcome, detail = prove_row(row, build, jobs, args.proof_seconds)
    print("\t".join([row["id"], row["unit"], outcome, row["test"],
                     f"{time.monotonic() - start:.0f}s", detail]))
    sys.exit(0 if outcome == "proved" else 1)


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
    run_parser.add_argument("--proof-seconds", type=int, default=PROOF_SECONDS)
    run_parser.add_argument("only", nargs="*")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--proof-seconds", type=int, default=PROOF_SECONDS)
    prove_parser.add_argument("id")
    sub.add_parser("relocate")
    args = parser.parse_args()
    {"draw": draw, "run": run, "prove": prove, "relocate": relocate}[args.command](args)


if __name__ == "__main__":
    main()
