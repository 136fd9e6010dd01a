# fence.i inside a loop with calls and branches around it
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 16
loop:
  addi t0, t0, 1
  fence.i
  call leaf
  andi t1, s0, 3
  bnez t1, 1f
  fence.i
1:
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
leaf:
  c.addi a0, 1
  ret
