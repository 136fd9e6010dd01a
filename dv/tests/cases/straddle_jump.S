# Three loops of two blocks each. The first block ends with a lui that
# straddles its end, and its upper half reads as a jump on its own. The second
# block owns an instruction across a page, so it is never cached and always
# follows the cached first block on the slow path.
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 400
  j loop_a

  # compressed head, upper half of the lui is a c.j
  .org 0xfc8
loop_a:
  .rept 15
  c.addi a0, 1
  .endr
  .2byte 0x02b7
  c.j astray_a
  c.addi s1, -1
  .rept 9
  c.addi a1, 1
  .endr
  .option push
  .option norvc
  addi a2, a2, 1
  .option pop
  c.bnez s1, loop_a
  li s1, 400
  j loop_b

  .org 0x1200
astray_a:
  .rept 8
  c.addi a3, 1
  .endr
  c.j astray_a

  # 32-bit head, upper half of the lui is a c.j
  .org 0x1fc8
loop_b:
  .option push
  .option norvc
  .rept 7
  addi a0, a0, 2
  .endr
  .option pop
  c.addi a0, 1
  .2byte 0x02b7
  c.j astray_b
  c.addi s1, -1
  .option push
  .option norvc
  .rept 4
  addi a1, a1, 2
  .endr
  .option pop
  c.addi a1, 1
  .option push
  .option norvc
  addi a2, a2, 1
  .option pop
  c.bnez s1, loop_b
  li s1, 400
  j loop_c

  .org 0x2200
astray_b:
  .rept 8
  c.addi a4, 1
  .endr
  c.j astray_b

  # shorter second block, the lui's upper half and the next parcel read as
  # a 32-bit jal 0x1fe ahead
  .org 0x2fd4
loop_c:
  .rept 15
  c.addi a0, 1
  .endr
  .2byte 0x02b7
  .2byte 0x006f
  c.addi4spn s0, sp, 1020
  c.addi s1, -1
  c.addi a1, 1
  c.addi a1, 1
  .option push
  .option norvc
  addi a2, a2, 1
  .option pop
  c.bnez s1, loop_c
  exit_ok

  .org 0x3100
astray_c:
  .rept 128
  c.addi a5, 1
  .endr
  c.j astray_c
