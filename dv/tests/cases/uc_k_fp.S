# Loop kernel: double-precision multiply-add over a small vector
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la a0, vec
  li a1, 400
  fcvt.d.l fa5, a1
loop:
  fld fa0, 0(a0)
  fld fa1, 8(a0)
  fld fa2, 16(a0)
  fmadd.d fa3, fa0, fa1, fa3
  fmadd.d fa4, fa1, fa2, fa4
  fmul.d fa0, fa0, fa5
  fadd.d fa3, fa3, fa0
  fsd fa3, 24(a0)
  fsd fa4, 32(a0)
  fsub.d fa4, fa4, fa2
  addi a1, a1, -1
  bnez a1, loop
  exit_ok

  .data
  .balign 8
vec:
  .double 1.5, 2.5, 0.25, 0.0, 0.0
