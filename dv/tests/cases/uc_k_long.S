# Loop kernel: 2 KiB of straight compressed ALU code over every row of both banks
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li a2, 110
  li a3, 1
  li a4, 2
  li a5, 3
  li s0, 4
  li s1, 5
  li a1, 6

  .balign 64
loop:
  .rept 126
  c.addi a3, 1
  c.add a4, a3
  c.xor a5, a4
  c.slli s0, 1
  c.or s1, a5
  c.sub a1, s0
  c.and a5, s1
  c.mv s0, a4
  .endr
  addi a2, a2, -1
  bnez a2, loop
  exit_ok
