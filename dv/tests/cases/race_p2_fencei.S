# The fill program with a fence.i right before the first call of every pass.
# The hot loop behind it was cached again since the last one, so its blocks
# are read from the micro-op cache while the fence.i is in flight.
  .include "exit.inc"
  .include "race_p2.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 12
  li s0, 24
outer:
  fence.i
  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10
  race_step \k
  .endr
  addi s0, s0, -1
  bnez s0, outer
  exit_ok

  hot_loop 12
  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10
  cold_line \k
  .endr
