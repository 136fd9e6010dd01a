# Cracked AMOs, lr/sc and a block of 15 compressed instructions ending in an AMO
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la a0, cell
  li t0, 1
  li s0, 8
  j loop17
  .balign 32
loop17:
  .rept 15
  c.addi t1, 1
  .endr
  amoadd.w t3, t0, (a0)
  amoswap.d t4, t0, (a0)
  amoor.w.aq t5, t0, (a0)
  amomaxu.d.aqrl t6, t0, (a0)
retry:
  lr.d a1, (a0)
  addi a1, a1, 1
  sc.d a2, a1, (a0)
  bnez a2, retry
  addi s0, s0, -1
  bnez s0, loop17
  exit_ok

  .data
  .balign 8
cell:
  .dword 0
