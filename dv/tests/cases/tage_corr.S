# Two branches that repeat the direction of an earlier random one
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 0xace1
  li s2, 0xb400
  li s0, 1500
loop:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 1
  beqz t3, 1f
  addi a0, a0, 1
1:
  addi a3, a3, 7
  xor a4, a4, a3
  andi t4, s1, 1
  beqz t4, 2f
  addi a1, a1, 1
2:
  slli a5, a3, 1
  bnez t3, 3f
  addi a2, a2, 1
3:
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
