# One function calls a leaf 40 times in a row, then returns
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 3
again:
  call g
  addi s0, s0, -1
  bnez s0, again
  exit_ok

g:
  addi sp, sp, -16
  sd ra, 0(sp)
  .rept 40
  call leaf
  .endr
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
leaf:
  c.addi a0, 1
  ret
