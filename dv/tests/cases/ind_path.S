# Dispatch loop: one indirect jump to four handlers 64 bytes apart, in a
# period-8 order where the two handlers before decide the next
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la s2, ops
  la s4, handlers
  li s0, 2400
  li s3, 0
dispatch:
  addi s0, s0, -1
  beqz s0, done
  add t0, s2, s3
  lbu t1, 0(t0)
  addi s3, s3, 1
  andi s3, s3, 7
  slli t1, t1, 6
  add t2, s4, t1
  jr t2
done:
  exit_ok

  .balign 256
handlers:
  c.addi a0, 1
  j dispatch
  .balign 64
  c.addi a1, 2
  j dispatch
  .balign 64
  c.addi a2, 3
  j dispatch
  .balign 64
  c.addi a3, 4
  j dispatch

  .data
ops:
  .byte 0, 2, 1, 3, 2, 0, 3, 1
