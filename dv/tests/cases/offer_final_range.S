# Blocks whose final range P3 shortens, lengthens or keeps, then a block that
# P3 lengthens past what the micro-op cache can hold
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 500
  li s1, 0
  j flip0

  # Four windows whose branches flip every pass, in opposite phase window to
  # window, so P3 overrides each block from 3 to 16 parcels or back. The
  # straight block and the tail are guessed right and kept.
  .macro flip_window index, next, branch
  .org 0x100 + 32 * \index
flip\index:
  c.addi a0, 1
  c.addi a1, 1
  \branch s1, \next
  .rept 13
  c.addi a2, 1
  .endr
  .endm

  flip_window 0, flip1, c.bnez
  flip_window 1, flip2, c.beqz
  flip_window 2, flip3, c.bnez
  flip_window 3, straight, c.beqz

  .org 0x180
straight:
  .option push
  .option norvc
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  xori t3, t3, 4
  addi t4, t4, 5
  addi t5, t5, 6
  addi t6, t6, 7
  xori a6, a6, 8
  .option pop
  xori s1, s1, 1
  c.addi s0, -1
  c.bnez s0, flip0

  # then the block across the page
  li s0, 300
  li s1, 0
  j flip4

  # Taken, the block at 0xfe8 is three parcels and cached. Not taken, it
  # runs to 0x1008 and owns the instruction across the page at 0x1000, so it
  # is never cached: a hit on its first instruction that P3 lengthens must
  # go down the slow path. The block ahead of it flips as well, so it always
  # follows an override.
  .org 0xfc8
flip4:
  c.addi a0, 1
  c.addi a1, 1
  c.beqz s1, bounce
  .rept 13
  c.addi a2, 1
  .endr
bounce:
  c.addi a0, 1
  c.addi a1, 1
  c.bnez s1, bounce_tail
  .rept 8
  c.addi a3, 1
  .endr
  .option push
  .option norvc
  addi a4, a4, 1
  .option pop
  c.addi a5, 1
  c.addi a5, 1
  c.addi a5, 1
bounce_tail:
  xori s1, s1, 1
  c.addi s0, -1
  c.bnez s0, flip4
  exit_ok
