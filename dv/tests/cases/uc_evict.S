# A resident loop, then a sweep of twenty lines that share its set, so the
# instruction cache evicts its line and the micro-op cache must drop both windows
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 12
outer:
  li s1, 16
  j chunk0

  .org 0x1040
chunk0:
  .rept 14
  c.addi a0, 1
  .endr
  addi t0, t0, 100
  .rept 12
  c.addi a1, 1
  .endr
  c.addi s1, -1
  c.bnez s1, chunk0
  j chunk1

  .org 0x2040
chunk1:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk2

  .org 0x3040
chunk2:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk3

  .org 0x4040
chunk3:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk4

  .org 0x5040
chunk4:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk5

  .org 0x6040
chunk5:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk6

  .org 0x7040
chunk6:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk7

  .org 0x8040
chunk7:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk8

  .org 0x9040
chunk8:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk9

  .org 0xa040
chunk9:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk10

  .org 0xb040
chunk10:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk11

  .org 0xc040
chunk11:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk12

  .org 0xd040
chunk12:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk13

  .org 0xe040
chunk13:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk14

  .org 0xf040
chunk14:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk15

  .org 0x10040
chunk15:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk16

  .org 0x11040
chunk16:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk17

  .org 0x12040
chunk17:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk18

  .org 0x13040
chunk18:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk19

  .org 0x14040
chunk19:
  c.addi a2, 1
  xori a3, a3, 5
  j chunk20

  .org 0x15040
chunk20:
  c.addi a2, 1
  xori a3, a3, 5
  c.addi s0, -1
  bnez s0, outer
  exit_ok
