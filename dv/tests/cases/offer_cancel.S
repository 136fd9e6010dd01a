# A random branch ahead of four windows whose branches flip every pass, so
# back-end redirects and overrides both meet blocks in flight
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 0xace1
  li s2, 0xb400
  li s0, 800
  li a5, 0
  j head

  # a 16-bit LFSR, whose low bit mispredicts about every other pass
  .org 0x100
head:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 1
  beqz t3, 1f
  c.addi t5, 1
  c.j flip0
1:
  c.addi t6, 1
  c.j flip0

  # P3 overrides each of these blocks every pass, taken to not taken or back
  .macro flip_window index, next, branch
  .org 0x140 + 32 * \index
flip\index:
  c.addi a0, 1
  c.addi a1, 1
  \branch a5, \next
  .rept 13
  c.addi a2, 1
  .endr
  .endm

  flip_window 0, flip1, c.bnez
  flip_window 1, flip2, c.beqz
  flip_window 2, flip3, c.bnez
  flip_window 3, tail, c.beqz

tail:
  xori a5, a5, 1
  c.addi s0, -1
  c.bnez s0, head
  exit_ok
