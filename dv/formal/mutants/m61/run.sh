#!/usr/bin/env bash
# Equivalence proof of mutant M61 of cu_uc_fill_write, unbounded
set -uo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../../.." && pwd)"
cd "$root"
build="${BUILD:-build}"
case "$build" in
  /*) ;;
  *) build="$root/$build" ;;
esac
out="$build/formal/mutants/m61"
limit=${FORMAL_TIMEOUT:-1200}
export TMPDIR=/tmp

for tool in sby yosys yosys-smtbmc bitwuzla python3 timeout; do
  command -v "$tool" >/dev/null || { echo "M61 NOT proved: $tool not found"; exit 1; }
done

# the gold file and the mutated copy side by side, the copy under its own name
rm -rf "${out:?}"
mkdir -p "$out/src"
for file in rtl/pkg/cu_pkg.sv rtl/hist/cu_tage_pkg.sv rtl/icache/cu_icache_pkg.sv \
  rtl/pred/cu_pred_pkg.sv rtl/uc/cu_uc_pkg.sv rtl/uc/cu_uc_fill_pkg.sv \
  rtl/include/cu_assert.svh rtl/uc/cu_uc_fill_write.sv; do
  cp "$file" "$out/src/" || { echo "M61 NOT proved: $file missing"; exit 1; }
done
cp "$here/m61.sby" "$here/cu_uc_fill_write_m61_formal.sv" "$out/src/"
python3 - "$out/src/cu_uc_fill_write_m61.sv" <<'PY' || { echo "M61 NOT proved: no mutated copy"; exit 1; }
import re, sys
sys.path.insert(0, "scripts")
import mutants
row = next((r for r in mutants.read_table() if r["id"] == "M61"), None)
if row is None or row["file"] != "rtl/uc/cu_uc_fill_write.sv":
    sys.exit("M61: no table row for rtl/uc/cu_uc_fill_write.sv")
text = mutants.mutated_text(row["file"], row)
if text is None:
    sys.exit("M61: line gone")
text, renamed = re.subn(r"^module cu_uc_fill_write\b", "module cu_uc_fill_write_m61", text,
                        flags=re.M)
if renamed != 1:
    sys.exit("M61: module not found")
with open(sys.argv[1], "w") as handle:
    handle.write(text)
PY

# both tasks side by side, one core each
start=$(date +%s)
(cd "$out/src" && timeout "$limit" nice -n 10 sby -f -j 2 --prefix "$out/m61" m61.sby) \
  >"$out/sby.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

prove=$(cat "$out/m61_prove/status" 2>/dev/null)
cover=$(cat "$out/m61_cover/status" 2>/dev/null)
reached=$(grep -c "reached cover statement" "$out/sby.log")
if [ $rc -eq 0 ] && [[ $prove == PASS* ]] && [[ $cover == PASS* ]] && [ "$reached" -eq 3 ]; then
  echo "M61 proved equivalent (unbounded, 1-induction with smtbmc bitwuzla, top cu_uc_fill_write), 3 of 3 covers reached, $seconds s"
  exit 0
fi
grep -E "summary|DONE|ERROR" "$out/sby.log" | tail -n 8
echo "M61 NOT proved (sby exit $rc, prove ${prove:-no status}, cover ${cover:-no status}, $reached covers reached, $seconds s), see $out/sby.log"
exit 1
