# A hot loop between ten cold lines of its micro-op cache rows, few enough to
# stay in the instruction cache, so every cold window is a fill into the rows
# that the hot loop reads.
  .include "exit.inc"
  .include "race_p2.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 12
  li s0, 24
outer:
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
