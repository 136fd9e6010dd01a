# fence.i at the end of its block, followed by a loop that runs from the
# micro-op cache, so the fetch behind every fence.i hits in the cache
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 40
  j top

  # The block of top holds no branch, so it runs to the end of the window
  # after its own and the fence.i is its last instruction. The next block
  # steered is the loop, which has been cached since the last fence.i.
  .balign 64
  .rept 15
  c.nop
  .endr
top:
  c.li s1, 8
  .option push
  .option norvc
  .rept 7
  addi a1, a1, 1
  .endr
  fence.i
  .option pop

  # one window, 16 micro-ops
hot:
  .rept 14
  c.addi a0, 1
  .endr
  c.addi s1, -1
  c.bnez s1, hot
  c.addi s0, -1
  c.bnez s0, top
  exit_ok
