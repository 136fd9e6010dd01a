# Loop kernel of seventeen 32-bit instructions, 68 bytes in three blocks
  .include "exit.inc"
  .option norvc
  .text
  .globl _start
_start:
  nop
  li a1, 400
loop:
  addi a2, a2, 1
  addi a3, a3, 2
  xor a4, a2, a3
  add a5, a5, a4
  slli t0, a5, 3
  sub t1, t0, a2
  or t2, t1, a3
  and t3, t2, a4
  add s0, s0, t3
  srli t4, s0, 5
  addi t5, t4, 9
  xor t6, t5, a2
  add s1, s1, t6
  sltu a6, s1, a5
  add a7, a7, a6
  addi a1, a1, -1
  bnez a1, loop
  exit_ok
