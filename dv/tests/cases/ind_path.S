# Dispatch loop: one indirect jump whose target follows the two before it
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la s2, ops
  la s4, table
  li s0, 2400
  li s3, 0
dispatch:
  add t0, s2, s3
  lbu t1, 0(t0)
  addi s3, s3, 1
  andi s3, s3, 7
  slli t1, t1, 3
  add t2, s4, t1
  ld t3, 0(t2)
  jr t3
op0:
  addi a0, a0, 1
  j next
op1:
  addi a1, a1, 2
  j next
op2:
  xori a2, a2, 3
  j next
op3:
  slli a3, a3, 1
  addi a3, a3, 1
next:
  addi s0, s0, -1
  bnez s0, dispatch
  exit_ok

  .data
  .balign 8
table:
  .dword op0, op1, op2, op3
ops:
  .byte 0, 2, 1, 3, 2, 0, 3, 1
