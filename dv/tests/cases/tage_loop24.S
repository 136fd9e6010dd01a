# Inner loop of 24 iterations: its exit repeats with a period of 24
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 300
outer:
  li t0, 24
inner:
  addi a0, a0, 1
  addi t0, t0, -1
  bnez t0, inner
  addi s0, s0, -1
  bnez s0, outer
  exit_ok
