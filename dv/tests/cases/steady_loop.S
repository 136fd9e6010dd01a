# A short loop with fixed branch outcomes, for the steady-state counter window
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 2000
  li s1, 0
loop:
  c.addi t0, 1
  .option push
  .option norvc
  addi t1, t1, 3
  .option pop
  jal ra, leaf
  c.addi t2, 1
  bnez s1, never
  addi a1, a1, 1
  bgez s0, always
  c.addi a2, 1
always:
  c.addi a3, 1
  xori a4, a4, 5
  addi s0, s0, -1
  bnez s0, loop
  exit_ok

leaf:
  c.addi a5, 1
  .option push
  .option norvc
  addi a6, a6, 2
  .option pop
  ret

never:
  c.addi s1, -1
  j loop
