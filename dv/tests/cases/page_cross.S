# Code across pages for the fault tests, run three times:
#   0x80001ffe  a 32-bit instruction whose second half is in page 0x80002000
#   0x80003000  the first instruction of a page, after code ending at the boundary
#   0x80005000  a page only the wrong path reaches, behind a jump at its end
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 3
loop:
  j straddle_lead

  .org 0x1ff0
straddle_lead:
  .rept 7
  c.addi t0, 1
  .endr
  # kept 32 bits wide, so that it straddles the page
  .option push
  .option norvc
  addi t1, t1, 1
  .option pop
  c.addi t2, 1
  j page_end_lead

  .org 0x2ff0
page_end_lead:
  .rept 8
  c.addi t3, 1
  .endr
  addi t4, t4, 1
  c.addi t5, 1
  j unreached_lead

  .org 0x4ff0
unreached_lead:
  .rept 6
  c.addi a0, 1
  .endr
  j finish

  .org 0x5000
  .rept 8
  addi a1, a1, 1
  .endr

  .org 0x6000
finish:
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
