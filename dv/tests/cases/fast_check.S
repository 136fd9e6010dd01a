# Two pieces of code for one virtual page, as in two_spaces. Every window
# starts a block in both, and the BTB entry that one piece trains is wrong in
# the other in its own way, while both stay in the micro-op cache.
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li a4, 1
  li s0, 30
outer:
  li s1, 4
  la t1, a_w0
  jr t1
back_a:
  li s1, 4
  la t1, b_w0
  jr t1
back_b:
  addi s0, s0, -1
  bnez s0, outer
  exit_ok

  .org 0x800
helper:
  c.addi a3, 1
  ret

  .org 0x2000
a_w0:
  .rept 4
  c.addi a0, 1
  .endr
  c.j a_w1

  .org 0x2040
a_w1:
  .rept 5
  c.addi a1, 1
  .endr
  c.j a_w2

  .org 0x2080
a_w2:
  c.addi a2, 1
  c.addi a2, 1
  .option push
  .option norvc
  jal ra, helper
  .option pop
  c.j a_w3

  .org 0x20c0
a_w3:
  c.addi a3, 1
  c.addi a3, 1
  c.bnez a4, a_w4
  .rept 4
  c.nop
  .endr

  .org 0x2100
a_w4:
  c.addi a0, 1
  c.addi a0, 1
  c.j a_w5

  .org 0x2140
a_w5:
  .rept 16
  c.addi a1, 1
  .endr
  c.j a_w6

  .org 0x2180
a_w6:
  .rept 16
  c.addi a2, 1
  .endr
  c.j a_w7

  .org 0x21c0
a_w7:
  c.addi s1, -1
  bnez s1, a_w0
  la t1, back_a
  jr t1

  # The second piece is shown at 0x8000_2000, so it leaves only by jr.
  .org 0x3000
  # c.addi under the c.j of a_w0
b_w0:
  .rept 8
  c.addi a0, 1
  .endr
  c.j b_w1

  .org 0x3040
  # addi over the slot of a_w1
b_w1:
  .rept 4
  c.addi a1, 1
  .endr
  .option push
  .option norvc
  addi a3, a3, 100
  .option pop
  c.addi a1, 1
  c.addi a1, 1
  c.j b_w2

  .org 0x3080
  # plain jal where a_w2 calls
b_w2:
  c.addi a2, 1
  c.addi a2, 1
  .option push
  .option norvc
  jal zero, b_w3
  .option pop

  .org 0x30c0
  # c.j where a_w3 has c.bnez
b_w3:
  c.addi a3, 1
  c.addi a3, 1
  c.j b_w4

  .org 0x3100
  # c.j to another target
b_w4:
  c.addi a0, 1
  c.addi a0, 1
  c.j b_w5_rest

  # A jal and a c.j inside the 16 parcels of a_w5 and a_w6, which hold no
  # branch. The parcels after each are run first, so the window is cached whole.
  .org 0x3140
b_w5:
  .rept 6
  c.addi a1, 1
  .endr
  .option push
  .option norvc
  jal zero, b_w6_rest
  .option pop
b_w5_rest:
  .rept 8
  c.addi a1, 1
  .endr
  c.j b_w5

  .org 0x3180
b_w6:
  .rept 7
  c.addi a2, 1
  .endr
  c.j b_w7
b_w6_rest:
  .rept 8
  c.addi a2, 1
  .endr
  c.j b_w6

  .org 0x31c0
b_w7:
  c.addi s1, -1
  bnez s1, b_w0
  la t1, back_b
  jr t1
