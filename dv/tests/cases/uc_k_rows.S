# Loop kernel: 16 blocks linked by jumps, each needing new rows in both banks
  .include "exit.inc"

  .macro alu count
  .rept \count / 8
  c.addi a3, 1
  c.add a4, a3
  c.xor a5, a4
  c.slli s0, 1
  c.or s1, a5
  c.sub a1, s0
  c.and a5, s1
  c.mv s0, a4
  .endr
  .rept \count % 8
  c.addi a3, 1
  .endr
  .endm

  .macro block this, next
block\this:
  alu 15
  c.j block\next
  .endm

  .text
  .globl _start
_start:
  nop
  li a2, 130
  c.j block0

  # Every block is 32 bytes and starts at parcel 8 of a window, so it needs
  # a row of each bank. The visit order steps five blocks at a time.
  .balign 64
  .rept 8
  c.nop
  .endr
  block 0, 5
  block 1, 6
  block 2, 7
  block 3, 8
  block 4, 9
  block 5, 10
  block 6, 11
  block 7, 12
  block 8, 13
  block 9, 14
  block 10, 15

  # last block of a pass
block11:
  alu 12
  c.addi a2, -1
  bnez a2, block0
  c.j done

  block 12, 1
  block 13, 2
  block 14, 3
  block 15, 4

done:
  exit_ok
