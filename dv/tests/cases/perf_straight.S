# Long straight loop body of 32-bit instructions for the decode figure
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 40
outer:
  .rept 64
  addi t0, t0, 1
  addi t1, t1, 3
  xor t2, t0, t1
  add a0, t2, t0
  slli a1, a0, 3
  sub a2, a1, t0
  or a3, a2, t1
  and a4, a3, t0
  .endr
  addi s0, s0, -1
  bnez s0, outer
  exit_ok
