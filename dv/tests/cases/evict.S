# 48 KiB of straight code run twice, more than the 32 KiB instruction cache
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 2
loop:
  .rept 12288
  addi t0, t0, 1
  .endr
  addi s0, s0, -1
  beqz s0, done
  j loop
done:
  exit_ok
