# Recursion 40 deep, past the 32 return-stack entries, then back up
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 4
again:
  li a0, 40
  call rec
  addi s0, s0, -1
  bnez s0, again
  exit_ok

rec:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  beqz a0, 1f
  addi a0, a0, -1
  call rec
1:
  ld a0, 0(sp)
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
