# 256 KiB of straight code, eight times the instruction cache, run once
  .include "exit.inc"
  .text
  .option norvc
  .globl _start
_start:
  nop
  li t0, 1
  li t1, 3
  # 8,192 groups of eight 32-bit instructions, 32 bytes each
  .rept 8192
  addi t0, t0, 1
  addi t1, t1, 3
  xor t2, t0, t1
  add a0, t2, t0
  slli a1, a0, 3
  sub a2, a1, t0
  or a3, a2, t1
  and a4, a3, t0
  .endr
  exit_ok
