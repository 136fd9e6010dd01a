# Direct calls through ra and t0, a direct jump over dead code and nested
# calls, for redirects that the back end raises at direct transfers
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 300
loop:
  jal ra, f1
  jal t0, f2
  j over
  c.addi a5, 1
over:
  jal ra, f3
  addi s0, s0, -1
  bnez s0, loop
  exit_ok

f1:
  addi a0, a0, 1
  ret
f2:
  addi a1, a1, 1
  jr t0
f3:
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, f1
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
