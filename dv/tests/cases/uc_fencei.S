# fence.i after a loop that runs from the micro-op cache, in another line
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 40
outer:
  li s1, 4
  j inner

  .balign 64
inner:
  .rept 28
  c.addi a0, 1
  .endr
  c.addi s1, -1
  c.bnez s1, inner
  j tail

  .balign 64
tail:
  fence.i
  c.addi s0, -1
  c.bnez s0, outer
  exit_ok
