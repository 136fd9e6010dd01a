# A hot loop between 24 cold lines of its micro-op cache rows. They fall into
# two instruction cache sets, twelve each and the hot line too, so every
# install evicts a line whose windows lie in the hot rows.
  .include "exit.inc"
  .include "race_p2.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 12
  li s0, 10
outer:
  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24
  race_step \k
  .endr
  addi s0, s0, -1
  bnez s0, outer
  exit_ok

  hot_loop 12
  # Starts spread over BTB sets, so the predictor runs ahead into the next
  # cold lines while a miss waits, and their prefetches land in later passes.
  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24
  cold_line \k, (\k % 16) * 2
  .endr
