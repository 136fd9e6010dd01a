# A resident loop, then seventeen lines of its instruction cache set
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 10
outer:
  li s1, 24
  j hot

  # The exit is learned, so the sweep is queued and prefetched while the last
  # passes still wait behind the back end, and its installs evict this line
  # under micro-op cache hits of it.
  .org 0x1040
hot:
  .rept 14
  c.addi a0, 1
  .endr
  addi t0, t0, 100
  .rept 12
  c.addi a1, 1
  .endr
  c.addi s1, -1
  c.bnez s1, hot
  j sweep1

  # Each sweep block starts at another parcel of its line, so the blocks fall
  # into different BTB sets.
  .org 0x2042
sweep1:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep2

  .org 0x3044
sweep2:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep3

  .org 0x4046
sweep3:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep4

  .org 0x5048
sweep4:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep5

  .org 0x604a
sweep5:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep6

  .org 0x704c
sweep6:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep7

  .org 0x804e
sweep7:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep8

  .org 0x9050
sweep8:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep9

  .org 0xa052
sweep9:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep10

  .org 0xb054
sweep10:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep11

  .org 0xc056
sweep11:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep12

  .org 0xd058
sweep12:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep13

  .org 0xe05a
sweep13:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep14

  .org 0xf05c
sweep14:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep15

  .org 0x1005e
sweep15:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep16

  .org 0x11060
sweep16:
  c.addi a2, 1
  xori a3, a3, 5
  j sweep17

  .org 0x12062
sweep17:
  c.addi a2, 1
  xori a3, a3, 5
  c.addi s0, -1
  bnez s0, outer
  exit_ok
