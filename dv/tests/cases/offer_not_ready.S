# Eight short blocks over four lines, each ending in a jump to the next line
# up or back, with one branch that flips every pass
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 800
  li s1, 0
  j part0

  .org 0x100
part0:
  c.addi a0, 1
  c.addi a1, 1
  addi t0, t0, 1
  c.j part1
  .org 0x120
part4:
  c.addi a2, 1
  xori t1, t1, 5
  c.addi a3, 1
  c.j part5

  .org 0x140
part1:
  c.addi a4, 1
  addi t2, t2, 2
  addi t3, t3, 3
  j part2
  .org 0x160
part5:
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.j part6

  .org 0x180
part2:
  addi t4, t4, 4
  c.addi a4, 1
  c.j part3
  .org 0x1a0
part6:
  xori t5, t5, 6
  addi t6, t6, 7
  c.j part7

  .org 0x1c0
part3:
  c.addi a0, 1
  c.bnez s1, 1f
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
1:
  c.j part4
  .org 0x1e0
part7:
  xori s1, s1, 1
  c.addi s0, -1
  c.bnez s0, part0
  exit_ok
