# A loop filling both windows of one line, for invalidations in mid-traffic
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 2000
  j loop

  .balign 64
loop:
  .rept 14
  c.addi a0, 1
  .endr
  addi t0, t0, 100
  .rept 12
  c.addi a1, 1
  .endr
  c.addi s0, -1
  c.bnez s0, loop
  exit_ok
