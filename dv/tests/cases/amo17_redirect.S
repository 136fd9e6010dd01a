# The block of 15 compressed instructions and an AMO behind a branch that
# follows a xorshift sequence, so it is often the first block after a
# redirect and is offered in its P2 cycle.
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la a0, cell
  li t0, 1
  li s0, 400
  li t2, 0x2545f491
  j block17

  .balign 32
block17:
  .rept 15
  c.addi t1, 1
  .endr
  amoadd.w t3, t0, (a0)
  slli t4, t2, 13
  xor t2, t2, t4
  srli t4, t2, 7
  xor t2, t2, t4
  slli t4, t2, 17
  xor t2, t2, t4
  andi t4, t2, 1
  addi s0, s0, -1
  beqz s0, done
  beqz t4, block17
  c.addi t5, 1
  j block17
done:
  exit_ok

  .data
  .balign 8
cell:
  .dword 0
