# Nine lines of straight code for the PMP tests, looped. A 32-bit
# instruction at 0x13e straddles into line 5, and line 8 holds the exit.
  .include "exit.inc"
  .text
  .option norvc
  .globl _start
_start:
  nop
  li s0, 12
loop:
  # end of the first line, then three more
  .rept 14 + 3 * 16
  addi t0, t0, 1
  .endr
  # fifth one, ending in the straddle
  .rept 15
  addi t1, t1, 1
  .endr
  .2byte 0x0001
  addi t1, t1, 2
  .2byte 0x0001
  # end of the sixth, then two more
  .rept 15 + 2 * 16
  addi t2, t2, 1
  .endr
  # ninth, the exit
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
