# A random branch, then one behind an unconditional jump that repeats its direction
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 0xace1
  li s2, 0xb400
  li s0, 1800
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
  j 2f
  # never run: a jump to the next instruction would look not taken in the log
  nop
2:
  andi t4, s1, 1
  beqz t4, 3f
  addi a1, a1, 1
3:
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
