#!/usr/bin/env bash
# Assemble one test program, run it under QEMU and write its commit trace
#   build_prog.sh <case.S> <output folder>
# Output: <name>.elf, <name>.hex (objcopy verilog image) and <name>.trace
# (one committed PC a line, in hex).
set -euo pipefail

source_file=$1
out=$2
name=$(basename "$source_file" .S)
base_addr=0x80000000
mkdir -p "$out"

for tool in riscv64-unknown-elf-gcc riscv64-unknown-elf-objcopy qemu-riscv64; do
  command -v "$tool" >/dev/null || { echo "build_prog: $tool not found" >&2; exit 1; }
done

riscv64-unknown-elf-gcc -march=rv64gc -mabi=lp64d -nostdlib -nostartfiles -static \
  -Wa,-I"$(dirname "$source_file")" -Wl,-Ttext=$base_addr -Wl,--no-relax -o "$out/$name.elf" "$source_file"
riscv64-unknown-elf-objcopy -O verilog -j .text "$out/$name.elf" "$out/$name.full.hex"

# Drop runs of 64 KiB or more of zero bytes, which an .org far ahead leaves
# behind. The image reads 0 where it has no byte, and the testbench would
# otherwise hold every byte of the gap.
awk -v min_lines=4096 '
  function hex(text,  i, value) {
    value = 0
    for (i = 1; i <= length(text); i++)
      value = value * 16 + index("0123456789abcdef", tolower(substr(text, i, 1))) - 1
    return value
  }
  function flush(  i) {
    if (zeros >= min_lines) {
      printf("@%08X\r\n", addr)
    } else {
      for (i = 1; i <= zeros; i++) print held[i]
    }
    zeros = 0
  }
  {
    text = $0
    sub(/\r$/, "", text)
  }
  text ~ /^@/ { flush(); addr = hex(substr(text, 2)); print; next }
  {
    count = split(text, bytes, " ")
    all_zero = 1
    for (i = 1; i <= count; i++) if (bytes[i] != "00") all_zero = 0
    if (all_zero) {
      held[++zeros] = $0
    } else {
      flush()
      print
    }
    addr += count
  }
  END { if (zeros < min_lines) flush() }
' "$out/$name.full.hex" >"$out/$name.hex"
rm "$out/$name.full.hex"

# one instruction per translation block, so every executed PC is logged
qemu-riscv64 -one-insn-per-tb -d exec,nochain -D "$out/$name.qemu.log" "$out/$name.elf"

sed -n 's|^Trace [0-9]*: 0x[0-9a-f]* \[[0-9a-f]*/\([0-9a-f]*\)/.*|\1|p' \
  "$out/$name.qemu.log" >"$out/$name.trace"
logged=$(grep -c '^Trace ' "$out/$name.qemu.log" || true)
converted=$(wc -l <"$out/$name.trace")
if [ "$logged" -eq 0 ] || [ "$logged" -ne "$converted" ]; then
  echo "build_prog: $name: $logged log lines, $converted converted" >&2
  exit 1
fi
