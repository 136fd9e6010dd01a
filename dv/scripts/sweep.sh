#!/usr/bin/env bash
# Seed sweep over the rows of dv/tests/sweep.txt, one runner call per group
set -uo pipefail
cd "$(dirname "$0")/../.."

sweep_list=${SWEEP_LIST:-dv/tests/sweep.txt}
test_list=${TEST_LIST:-dv/tests/testlist.txt}
only_groups="${SWEEP_GROUPS:-}"
export SEEDS="${SEEDS:-40}" SEED_BASE="${SEED_BASE:-2000}"

# groups of the sweep list
declare -a labels=()
declare -A group_rows=() listed=()
label=""
while read -r line; do
  name=${line%% *}
  case $name in
    '' | '#'*) continue ;;
    '['*)
      label=$(sed -E 's/^\[(.*)\].*$/\1/' <<<"$line")
      labels+=("$label")
      group_rows[$label]=""
      ;;
    *)
      if [ -z "$label" ]; then
        echo "sweep: row $name of $sweep_list comes before any group" >&2
        exit 1
      fi
      group_rows[$label]+="$name "
      listed[$name]=1
      ;;
  esac
done <"$sweep_list"

# every row of the test list is swept or named as not swept
mapfile -t test_rows < <(grep -v '^\s*#' "$test_list" | awk 'NF {print $1}')
declare -A in_tests=()
missing=0
for name in "${test_rows[@]}"; do
  in_tests[$name]=1
done
for name in "${test_rows[@]}"; do
  # a row <test>_s<seed> pins a failing seed of a row that is swept
  [[ $name =~ ^(.*)_s[0-9]+$ ]] && [ -n "${in_tests[${BASH_REMATCH[1]}]:-}" ] && continue
  if [ -z "${listed[$name]:-}" ]; then
    echo "sweep: row $name of $test_list is missing from $sweep_list" >&2
    missing=1
  fi
done
for name in "${!listed[@]}"; do
  if [ -z "${in_tests[$name]:-}" ]; then
    echo "sweep: row $name of $sweep_list is not in $test_list" >&2
    missing=1
  fi
done
[ "$missing" -eq 0 ] || exit 1

# one runner call per group, in the order of the list
status=0
for label in "${labels[@]}"; do
  [ "$label" = "not swept" ] && continue
  [ -n "$only_groups" ] && ! grep -qE "$only_groups" <<<"$label" && continue
  rows=$(xargs <<<"${group_rows[$label]}" | tr ' ' '|')
  [ -n "$rows" ] || continue
  echo "== group $label, seeds $SEED_BASE to $((SEED_BASE + SEEDS - 1)), $(date '+%F %T')"
  TESTS="$rows" dv/run_tests.sh || status=1
  echo
done
echo "== sweep done $(date '+%F %T')"
exit "$status"
