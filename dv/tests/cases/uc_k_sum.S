# Loop kernel: four-way unrolled load and sum, one taken branch an iteration
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la a0, buf
  li a1, 400
loop:
  ld a2, 0(a0)
  ld a3, 8(a0)
  ld a4, 16(a0)
  ld a5, 24(a0)
  add s0, s0, a2
  add s1, s1, a3
  add s0, s0, a4
  add s1, s1, a5
  xor t0, a2, a3
  add t1, t1, t0
  srli t2, a4, 3
  add t1, t1, t2
  addi a1, a1, -1
  bnez a1, loop
  exit_ok

  .data
  .balign 8
buf:
  .dword 1, 2, 3, 4
