# The fill program with its cold lines at different parcels, so their BTB
# entries stay and few other lines are fetched. Random invalidations then
# mostly fall on lines of the hot rows.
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
  cold_line \k, \k * 2
  .endr
