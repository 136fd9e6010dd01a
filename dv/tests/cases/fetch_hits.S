# A ring of 32 short blocks over 16 lines, each ending in a jump to the next
# half-line, so the slow path can fetch one block a cycle from the cache
# while fills of invalidated lines wait for the fetch port
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 600
  j ring

  .balign 64
ring:
  .rept 31
  c.addi a0, 1
  c.addi a1, 1
  c.j 1f
  .balign 32
1:
  .endr
  c.addi s0, -1
  bnez s0, ring
  exit_ok
