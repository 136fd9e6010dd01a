# Loop kernel: 24 instructions with a forward branch that is never taken
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la a0, buf
  li a1, 300
  li s1, 0
loop:
  ld a2, 0(a0)
  addi a2, a2, 5
  sd a2, 0(a0)
  lw a3, 8(a0)
  slli a4, a3, 2
  add a4, a4, a3
  sw a4, 12(a0)
  andi a5, a2, 15
  or s0, s0, a5
  sltu t0, a5, a4
  add t1, t1, t0
  bnez s1, rare
  mv t2, a2
  srai t2, t2, 1
  sub t3, t2, a3
  xor t4, t3, a4
  and t5, t4, a5
  add t6, t6, t5
  lui t0, 0x12
  addiw t0, t0, 0x345
  xor t6, t6, t0
  addi a1, a1, -1
  addi s0, s0, 1
  bnez a1, loop
  exit_ok

rare:
  li s1, 0
  j loop

  .data
  .balign 8
buf:
  .dword 7, 9
