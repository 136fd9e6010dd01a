# 32 calls deep under slow commits, with call slots skipped while the
# speculative return stack is full
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 24
  li s1, 31
again:
  li a0, 31
  jal rec
  addi s0, s0, -1
  bnez s0, again
  exit_ok

# The 32 calls fill the store without waiting for a commit, so it is still
# full when the base case and the way back up reach P3. The base case leaves
# through the beqz ahead of the recursive call, and every level but the
# outermost leaves through the bne ahead of the call of leaf.
rec:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  beqz a0, 1f
  addi a0, a0, -1
  jal rec
1:
  ld a0, 0(sp)
  bne a0, s1, 2f
  jal leaf
2:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

leaf:
  ret
