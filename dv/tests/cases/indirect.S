# Indirect jumps through a table and indirect calls
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 24
loop:
  andi t0, s0, 3
  slli t0, t0, 3
  la t1, table
  add t1, t1, t0
  ld t2, 0(t1)
  jr t2
case0:
  addi a0, a0, 1
  j join
case1:
  addi a1, a1, 1
  j join
case2:
  la t3, helper
  jalr t3
  j join
case3:
  c.addi a2, 1
join:
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
helper:
  addi a3, a3, 1
  ret

  .section .rodata
  .balign 8
table:
  .dword case0, case1, case2, case3
