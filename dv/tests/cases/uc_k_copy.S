# Loop kernel: block copy of 32 bytes with pointer updates
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la a0, src
  la a1, dst
  li a2, 400
loop:
  ld a3, 0(a0)
  ld a4, 8(a0)
  ld a5, 16(a0)
  ld s0, 24(a0)
  sd a3, 0(a1)
  sd a4, 8(a1)
  sd a5, 16(a1)
  sd s0, 24(a1)
  addi a0, a0, 32
  addi a1, a1, 32
  andi a0, a0, -257
  andi a1, a1, -257
  addi a2, a2, -1
  bnez a2, loop
  exit_ok

  .data
  .balign 512
src:
  .zero 256
dst:
  .zero 256
