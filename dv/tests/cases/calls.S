# Calls and returns: jal, jalr, c.jr, c.jalr, tail calls and a call chain
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 10
loop:
  call f1
  la t0, f2
  c.jalr t0
  jal t5, f3
  call chain
  addi s0, s0, -1
  bnez s0, loop
  exit_ok

f1:
  addi a0, a0, 1
  ret
f2:
  c.addi a1, 2
  c.jr ra
f3:
  addi a2, a2, 3
  jr t5

chain:
  addi sp, sp, -16
  sd ra, 0(sp)
  call g1
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
g1:
  addi sp, sp, -16
  sd ra, 0(sp)
  call g2
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
g2:
  addi a3, a3, 1
  # tail call
  j g3
g3:
  addi a4, a4, 1
  ret
