# Nested loops with taken and not-taken conditional branches
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 12
outer:
  li s1, 7
inner:
  andi t0, s1, 1
  beqz t0, even
  addi t1, t1, 1
  c.j next
even:
  addi t2, t2, 2
  blt t2, s0, next
  c.addi t3, 1
next:
  addi s1, s1, -1
  bgtz s1, inner
  li a0, 3
count:
  c.addi a0, -1
  c.bnez a0, count
  bgeu s0, a0, 1f
  nop
1:
  addi s0, s0, -1
  bnez s0, outer
  exit_ok
