# Redirects into cached code that runs into a window the micro-op cache never
# holds, because its block owns the instruction across a page boundary
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 0xace1
  li s2, 0xb400
  li s0, 1200
  j head

  # Two bits of a 16-bit LFSR pick one of three ways. The first branch
  # mispredicts about every other pass, so most ways start at a redirect.
  .org 0x100
head:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 1
  beqz t3, lead0
  andi t3, s1, 32
  bnez t3, 1f
  j miss0
1:
  j lead1

  # one cached block, then the block at 0xfe0 that misses
  .org 0xfc0
lead0:
  .option push
  .option norvc
  addi t4, t4, 1
  addi t5, t5, 2
  addi t6, t6, 3
  xori a6, a6, 4
  addi a7, a7, 5
  addi t4, t4, 6
  addi t5, t5, 7
  addi t6, t6, 8
miss0:
  addi a6, a6, 9
  addi a7, a7, 10
  addi t4, t4, 11
  addi t5, t5, 12
  addi t6, t6, 13
  xori a6, a6, 14
  addi a7, a7, 15
  .option pop
  c.addi a3, 1
  .option push
  .option norvc
  addi t0, t0, 1000
  .option pop
  c.addi a2, 1
  j tail

  .org 0x1040
tail:
  addi s0, s0, -1
  bnez s0, head
  exit_ok

  # two cached blocks, then the block at 0x1fe0 that misses
  .org 0x1fa0
lead1:
  .option push
  .option norvc
  .rept 4
  addi t4, t4, 1
  addi t5, t5, 2
  addi t6, t6, 3
  xori a6, a6, 4
  .endr
  addi a6, a6, 9
  addi a7, a7, 10
  addi t4, t4, 11
  addi t5, t5, 12
  addi t6, t6, 13
  xori a6, a6, 14
  addi a7, a7, 15
  .option pop
  c.addi a3, 1
  .option push
  .option norvc
  addi t0, t0, 1000
  .option pop
  c.addi a2, 1
  j tail
