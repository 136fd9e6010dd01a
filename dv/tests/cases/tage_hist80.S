# A branch not taken once every 40 iterations, two history bits an iteration,
# so telling its turn needs 80 bits of history
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 6000
  li t1, 40
loop:
  addi t1, t1, -1
  bnez t1, 1f
  li t1, 40
1:
  addi a0, a0, 1
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
