# Forty-eight blocks that end after two branches, more than the micro-BTB holds
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 60
  li s4, 0
  li s5, 0
  li s6, 0
  j groups

  # Each group is 24 bytes. The first pass takes every first branch and the
  # next six take every second one, entering at even and odd groups in turn,
  # so that the BTB holds both branches for every group start. From then on
  # neither is taken, each block falls through after its second branch, and
  # the micro-BTB's 16-parcel guess on a miss is cut to 12 parcels at P3.
  .balign 64
groups:
  .rept 48
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  beqz s5, .+16
  c.addi a4, 1
  c.addi a5, 1
  c.addi a0, 1
  c.addi a1, 1
  beqz s6, .+28
  .endr

  # landing places of the last two groups' branches
  c.j tail
  .rept 11
  c.nop
  .endr
  c.j tail
  .rept 11
  c.nop
  .endr

tail:
  addi s4, s4, 1
  li s5, 1
  li t0, 7
  bgeu s4, t0, steady
  andi t1, s4, 1
  beqz t1, 1f
  j groups
1:
  j groups + 24
steady:
  li s6, 1
  addi s0, s0, -1
  beqz s0, done
  j groups
done:
  exit_ok
