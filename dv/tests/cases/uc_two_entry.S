# A loop that enters one window at parcel 0 and again at parcel 8
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 400
  j window

  .balign 32
window:
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.j middle
  c.addi a3, 1
  c.addi a3, 1
  c.addi a3, 1
  c.addi a3, 1
second:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a4, 1
  c.j back

  .balign 32
middle:
  c.addi t0, 1
  xori t1, t1, 3
  c.j second
back:
  c.addi t2, 1
  c.addi s0, -1
  c.bnez s0, window
  exit_ok
