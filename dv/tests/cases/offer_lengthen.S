# Six blocks that start at parcel 10 of their window and either end at a
# branch two parcels on or run ten parcels into the next window
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 600
  li s1, 0
  j entry0

  # The branches follow s1, which flips every pass. The micro-BTB keeps the
  # last outcome, so P3 overrides every block: a taken guess is lengthened
  # into the next window and a not-taken guess is cut back to three parcels.
  .macro window index, landing
  .org 0x100 + 32 * \index
  .rept 10
  c.addi a2, 1
  .endr
entry\index:
  c.addi a0, 1
  c.addi a1, 1
  c.bnez s1, \landing
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  .endm

  window 0, land0
  window 1, land1
  window 2, land2
  window 3, land3
  window 4, land4
  window 5, land5

  # both outcomes of the sixth window's branch reach the tail at parcel 10
  .org 0x1c0
  .rept 10
  c.addi a2, 1
  .endr
tail:
  xori s1, s1, 1
  c.addi s0, -1
  c.bnez s0, entry0
  c.j done

  # taken branches land here and go on to the next window's entry
  .org 0x200
land0:
  c.addi a4, 1
  c.j entry1
land1:
  c.addi a4, 1
  c.j entry2
land2:
  c.addi a4, 1
  c.j entry3
land3:
  c.addi a4, 1
  c.j entry4
land4:
  c.addi a4, 1
  c.j entry5
land5:
  c.addi a4, 1
  c.j tail

done:
  exit_ok
