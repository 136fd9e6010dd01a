# Eight cached blocks of 32-bit code whose starts share one BTB set, each
# ending in a jal. Four ways cannot hold eight entries, so many jals are not
# predicted and F2 cuts the block. The fallthrough of a block at 0x...fda owns
# an instruction across a page, so it is never cached, and it holds a jal that
# the BTB never learns, because only the wrong path fetches it.
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 500
  j head

  .option push
  .option norvc

  .org 0x100
head:
  addi a0, a0, 1
  jal zero, block_0

  .org 0x200
tail:
  addi s1, s1, -1
  bne s1, zero, head
  jal zero, done

  .macro conflict index, address, next
  .org \address
block_\index:
  .rept 7
  addi a1, a1, \index
  .endr
  jal zero, \next
  addi t1, t1, 1
  addi t1, t1, 2
  jal zero, astray
  .endm

  conflict 0, 0x27da, block_1
  conflict 1, 0x2fda, block_2
  conflict 2, 0x37da, block_3
  conflict 3, 0x3fda, block_4
  conflict 4, 0x47da, block_5
  conflict 5, 0x4fda, block_6

  .org 0x5100
astray:
  .rept 16
  addi t2, t2, 1
  .endr
  jal zero, astray

  .org 0x5200
done:
  .option pop
  exit_ok

  .option push
  .option norvc
  conflict 6, 0x57da, block_7
  conflict 7, 0x5fda, tail
  .option pop
