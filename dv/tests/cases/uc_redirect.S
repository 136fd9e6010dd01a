# Branches on a 16-bit LFSR over more blocks than the micro-BTB holds
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 0xace1
  li s2, 0xb400
  li s0, 250
loop:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 1
  beqz t3, 1f
  addi a0, a0, 1
  xori a1, a1, 0
1:
  andi t3, s1, 32
  bnez t3, 2f
  addi a1, a1, 2
2:
  andi t3, s1, 1024
  beqz t3, 3f
  addi a2, a2, 3
3:
  andi t3, s1, 16
  bnez t3, 4f
  addi a3, a3, 4
  xori a4, a4, 3
4:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 512
  beqz t3, 5f
  addi a4, a4, 5
5:
  andi t3, s1, 8
  bnez t3, 6f
  addi a5, a5, 6
6:
  andi t3, s1, 256
  beqz t3, 7f
  addi a0, a0, 7
  xori a1, a1, 6
7:
  andi t3, s1, 4
  bnez t3, 8f
  addi a1, a1, 8
8:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 128
  beqz t3, 9f
  addi a2, a2, 9
9:
  andi t3, s1, 2
  bnez t3, 10f
  addi a3, a3, 10
  xori a4, a4, 9
10:
  andi t3, s1, 64
  beqz t3, 11f
  addi a4, a4, 11
11:
  andi t3, s1, 1
  bnez t3, 12f
  addi a5, a5, 12
12:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 32
  beqz t3, 13f
  addi a0, a0, 13
  xori a1, a1, 12
13:
  andi t3, s1, 1024
  bnez t3, 14f
  addi a1, a1, 14
14:
  andi t3, s1, 16
  beqz t3, 15f
  addi a2, a2, 15
15:
  andi t3, s1, 512
  bnez t3, 16f
  addi a3, a3, 16
  xori a4, a4, 15
16:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 8
  beqz t3, 17f
  addi a4, a4, 17
17:
  andi t3, s1, 256
  bnez t3, 18f
  addi a5, a5, 18
18:
  andi t3, s1, 4
  beqz t3, 19f
  addi a0, a0, 19
  xori a1, a1, 18
19:
  andi t3, s1, 128
  bnez t3, 20f
  addi a1, a1, 20
20:
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
