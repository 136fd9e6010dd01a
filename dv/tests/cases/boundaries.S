# Compressed and 32-bit code with 32-bit instructions straddling a 32-byte
# window, a 64-byte line and a 4 KiB page
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 5
loop:
  j window
  .balign 32
window:
  .rept 15
  c.addi t1, 1
  .endr
  addi t2, t2, 5
  j line
  .balign 64
line:
  .rept 31
  c.addi t3, 1
  .endr
  xori t4, t3, 0x55
  j page_tail
  .balign 4096
  .skip 4088
page_tail:
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  addi a3, a3, 7
  c.addi a4, 1
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
