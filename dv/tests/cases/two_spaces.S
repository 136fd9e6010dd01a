# Two pieces of code for one virtual page. The testbench shows the page at
# 0x80003000 at virtual 0x80002000 under a second ASID, so the branch that the
# first piece takes at offset 8 meets an ordinary instruction in the second.
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 20
main:
  li s1, 30
  la t0, code_a
  jr t0
back_a:
  li a5, 30
  la t0, code_b
  jr t0
back_b:
  addi s0, s0, -1
  bnez s0, main
  exit_ok

  .org 0x2000
code_a:
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi s1, -1
  c.bnez s1, code_a
  la t0, back_a
  jr t0

  .org 0x3000
code_b:
  .rept 12
  c.addi a4, 1
  .endr
  c.addi a5, -1
  c.bnez a5, code_b
  la t0, back_b
  jr t0
