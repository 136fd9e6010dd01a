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
riscv64-unknown-elf-objcopy -O verilog -j .text "$out/$name.elf" "$out/$name.hex"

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
