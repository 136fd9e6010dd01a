# A loop of 160 short blocks, each ending in a taken branch over one
# instruction, so that every commit of the first iterations changes a
# predictor array while the predictions are already right
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 12
loop:
  .rept 160
  addi t0, t0, 1
  addi t1, t1, 2
  beq zero, zero, 1f
  addi t2, t2, 3
1:
  .endr
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
