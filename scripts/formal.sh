#!/usr/bin/env bash
# SymbiYosys proofs of dv/formal, one line per property and a failure on any
# property that fails, stays undecided or never ran
set -uo pipefail
cd "$(dirname "$0")/.."

tasks=("$@")
[ ${#tasks[@]} -gt 0 ] || tasks=(uopq ftq)
out="${BUILD:-build}/formal"
limit=${FORMAL_TIMEOUT:-540}
known_list=dv/tests/known_issues.txt
export TMPDIR=/tmp

for tool in sby yosys yosys-abc yices-smt2 python3; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done

# the tasks run side by side, each on one core
mkdir -p "$out"
start=$(date +%s)
for task in "${tasks[@]}"; do
  rm -rf "${out:?}/$task"
  (
    timeout "$limit" sby -f -d "$out/$task" "dv/formal/$task.sby" >"$out/$task.log" 2>&1
    echo $? >"$out/$task.rc"
  ) &
done
wait

python3 - "$out" "$known_list" "${tasks[@]}" <<'EOF'
import json, os, sqlite3, sys
out, known_list, tasks = sys.argv[1], sys.argv[2], sys.argv[3:]
known = set()
if os.path.exists(known_list):
    known = {l.split()[0] for l in open(known_list) if l.strip() and not l.startswith('#')}
failed = 0
for task in tasks:
    db = os.path.join(out, task, 'status.sqlite')
    rc = open(os.path.join(out, task + '.rc')).read().strip()
    rows = []
    if os.path.exists(db):
        rows = sqlite3.connect(db).execute(
            'select p.hdlname, (select s.status || " " || s.data from task_property_status s'
            ' where s.task_property = p.id order by s.id desc limit 1)'
            ' from task_property p where p.kind = "ASSERT" order by p.id').fetchall()
    if not rows:
        print(f'formal_{task}: no result (sby exit {rc}), see {out}/{task}.log')
        failed = 1
    # instances of one property in a generate loop share a line
    results = {}
    for hdlname, status in rows:
        name = f'formal_{task}.' + hdlname.replace('\\', '').split('.')[-1]
        state, _, data = (status or 'UNKNOWN').partition(' ')
        step = json.loads(data).get('step') if state == 'FAIL' else None
        old_state, old_step = results.get(name, ('PASS', None))
        if old_state == 'FAIL' and state != 'FAIL':
            state, step = old_state, old_step
        elif old_state != 'PASS' and state == 'PASS':
            state = old_state
        results[name] = (state, step)
    for name, (state, step) in results.items():
        if state == 'PASS':
            print(f'{name:42s} proved, unbounded')
        elif state == 'FAIL':
            note = ', known issue' if name in known else ''
            print(f'{name:42s} FAILED, counterexample of depth {step}{note}')
            failed |= name not in known
        else:
            print(f'{name:42s} UNDECIDED (sby exit {rc})')
            failed = 1
sys.exit(failed)
EOF
status=$?
echo "formal: $(($(date +%s) - start)) s, $([ $status -eq 0 ] && echo passed || echo failed)"
exit $status
