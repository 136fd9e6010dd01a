# Straight-line integer code, 32-bit and compressed, run a few times
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 6
outer:
  .rept 24
  addi t0, t0, 1
  c.addi t1, 3
  xor t2, t0, t1
  c.mv a0, t2
  slli a1, a0, 3
  sub a2, a1, t0
  c.add a3, a2
  lui a4, 0x12345
  addiw a5, a4, -7
  c.andi a5, 12
  sraiw a6, a5, 2
  mulw a7, a6, t1
  .endr
  addi s0, s0, -1
  bnez s0, outer
  exit_ok
