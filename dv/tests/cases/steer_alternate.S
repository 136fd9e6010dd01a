# Six windows whose branches flip every pass, in opposite phase window to window
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 300
  li s1, 0
  j loop

  # The micro-BTB keeps the last outcome and TAGE learns the flip, so P3
  # overrides every block, taken to not taken or back. Both outcomes lead to
  # the next window.
  .balign 64
loop:
  c.addi a0, 1
  c.addi a1, 1
  c.bnez s1, 1f
  .rept 13
  c.addi a2, 1
  .endr
1:
  c.addi a0, 1
  c.addi a1, 1
  c.beqz s1, 2f
  .rept 13
  c.addi a3, 1
  .endr
2:
  c.addi a0, 1
  c.addi a1, 1
  c.bnez s1, 3f
  .rept 13
  c.addi a4, 1
  .endr
3:
  c.addi a0, 1
  c.addi a1, 1
  c.beqz s1, 4f
  .rept 13
  c.addi a5, 1
  .endr
4:
  c.addi a0, 1
  c.addi a1, 1
  c.bnez s1, 5f
  .rept 13
  c.addi a2, 1
  .endr
5:
  c.addi a0, 1
  c.addi a1, 1
  c.beqz s1, 6f
  .rept 13
  c.addi a3, 1
  .endr
6:
  xori s1, s1, 1
  c.addi s0, -1
  c.bnez s0, loop
  exit_ok
