# Recursion 20 deep: at the base case the predicted path recurses on, past
# the 32 return-stack entries, until the back end redirects
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 30
again:
  li a0, 20
  call rec
  addi s0, s0, -1
  bnez s0, again
  exit_ok

rec:
  addi sp, sp, -16
  sd ra, 8(sp)
  beqz a0, 1f
  addi a0, a0, -1
  call rec
1:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
