# Two instruction streams through the same bytes. Stream A runs a lui that
# straddles the page at 0x80001000, whose upper half is a c.j that stream B
# jumps to directly. The block at 0x80001000 is cached from stream B with an
# instruction at its first parcel, so stream A finds the wrong entry parcel
# there and the stale taken slot of stream B.
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 0xace1
  li s2, 0xb400
  li s0, 800
  j loop

  .org 0xf00
loop:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 3
  beqz t3, 1f
  j stream_a
1:
  j stream_b

  .org 0xfe0
stream_a:
  .rept 15
  c.addi a0, 1
  .endr
  # low half of lui t0 at 0x80000ffe, its upper half is the c.j below
  .2byte 0x02b7
stream_b:
  c.j join_b
  c.addi a1, 1
  c.addi a1, 2
  addi a3, a3, 3
  c.j next
join_b:
  c.addi a2, 1
next:
  c.addi s0, -1
  bnez s0, loop
  exit_ok
