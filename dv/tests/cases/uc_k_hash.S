# Loop kernel: multiplicative hash of a counter, twelve instructions
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li a0, 0x100000001b3
  li a1, 0
  li a2, 600
  li a3, 0x5bd1e995
loop:
  xor a1, a1, a2
  mul a1, a1, a0
  srli a4, a1, 29
  xor a1, a1, a4
  mulw a5, a1, a3
  add a1, a1, a5
  slli a4, a1, 7
  sub a1, a1, a4
  addiw a5, a5, 13
  xor a1, a1, a5
  addi a2, a2, -1
  bnez a2, loop
  exit_ok
