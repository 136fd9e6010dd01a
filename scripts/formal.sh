#!/usr/bin/env bash
# SymbiYosys proofs and reachability covers of dv/formal, one line per property.
# Fails on a property that fails, stays undecided or never ran, and on a cover
# that is not reached, unless dv/tests/known_issues.txt lists it.
set -uo pipefail
cd "$(dirname "$0")/.."

harnesses=("$@")
[ ${#harnesses[@]} -gt 0 ] || harnesses=(uopq ftq)
out="$(pwd)/${BUILD:-build}/formal"
limit=${FORMAL_TIMEOUT:-600}
known_list=dv/tests/known_issues.txt
export TMPDIR=/tmp

for tool in sby yosys yosys-abc yices-smt2 python3; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done

# every task of every harness runs on one core, all side by side
mkdir -p "$out"
start=$(date +%s)
runs=()
for harness in "${harnesses[@]}"; do
  [ -f "dv/formal/$harness.sby" ] || { echo "formal: no dv/formal/$harness.sby"; exit 1; }
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' "dv/formal/$harness.sby"); do
    run="${harness}_$task"
    runs+=("$run")
    rm -rf "${out:?}/$run" "$out/$run.rc" "$out/$run.log"
    (
      cd dv/formal && timeout "$limit" sby -f -d "$out/$run" "$harness.sby" "$task" \
        >"$out/$run.log" 2>&1
      echo $? >"$out/$run.rc"
    ) &
  done
done
wait

python3 - "$out" "$known_list" "${runs[@]}" <<'EOF'
import json, os, re, sqlite3, sys
out, known_list, runs = sys.argv[1], sys.argv[2], sys.argv[3:]
known = set()
if os.path.exists(known_list):
    known = {l.split()[0] for l in open(known_list) if l.strip() and not l.startswith('#')}
failed = 0
for run in runs:
    harness, task = run.rsplit('_', 1)
    rc = open(os.path.join(out, run + '.rc')).read().strip()
    config = open(os.path.join('dv/formal', harness + '.sby')).read()
    depth = re.search(rf'^{task}: depth (\d+)', config, re.M)
    bounded = re.search(rf'^{task}: mode bmc', config, re.M)
    db = os.path.join(out, run, 'status.sqlite')
    kind = 'COVER' if task.startswith('cover') else 'ASSERT'
    rows = []
    if os.path.exists(db):
        rows = sqlite3.connect(db).execute(
            'select p.hdlname, p.kind, (select s.status || " " || s.data'
            ' from task_property_status s where s.task_property = p.id'
            ' order by s.id desc limit 1) from task_property p'
            ' where p.kind = ? order by p.id', (kind,)).fetchall()
    if not rows:
        print(f'formal_{harness} {task}: no result (sby exit {rc}), see {out}/{run}.log')
        failed = 1
    # instances of one property in a generate loop share a line
    results = {}
    for hdlname, kind, status in rows:
        name = f'formal_{harness}.' + hdlname.replace('\\', '').split('.')[-1]
        state, _, data = (status or 'UNKNOWN').partition(' ')
        # a bounded run that passes marks no property itself
        if bounded and rc == '0' and state == 'UNKNOWN':
            state = 'PASS'
        step = json.loads(data).get('step') if data else None
        if kind == 'COVER':
            state = {'PASS': 'REACHED', 'FAIL': 'UNREACHED'}.get(state, state)
        old = results.get(name)
        if old is None or old[0] in ('PASS', 'REACHED'):
            results[name] = (state, step)
    for name, (state, step) in results.items():
        if state == 'PASS' and bounded:
            line = f'no counterexample to depth {depth.group(1)} (bounded, {task})'
        elif state == 'PASS':
            line = 'proved, unbounded'
        elif state == 'REACHED':
            line = f'cover reached at depth {step} ({task})'
        elif state == 'FAIL':
            line = f'FAILED, counterexample of depth {step} ({task})'
        elif state == 'UNREACHED':
            line = 'cover NOT REACHED within the cover depth'
        else:
            line = f'UNDECIDED (sby exit {rc}, {task})'
        bad = state not in ('PASS', 'REACHED')
        if bad and name in known:
            line += ', known issue'
        failed |= bad and name not in known
        print(f'{name:40s} {line}')
sys.exit(failed)
EOF
status=$?
echo "formal: $(($(date +%s) - start)) s, $([ $status -eq 0 ] && echo passed || echo failed)"
exit $status
