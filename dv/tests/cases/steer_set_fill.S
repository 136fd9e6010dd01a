# Eight hot windows of one micro-op cache set behind a ninth from the slow path
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s0, 300
  j hot0

  # Each block starts at another parcel of its window, so the blocks fall
  # into different BTB sets (start bits 10:1) while sharing one set here.
  .org 0x400
hot0:
  .rept 7
  c.addi a0, 1
  .endr
  j hot1

  .org 0xc02
hot1:
  .rept 7
  c.addi a1, 1
  .endr
  j hot2

  .org 0x1404
hot2:
  .rept 7
  c.addi a2, 1
  .endr
  j hot3

  .org 0x1c06
hot3:
  .rept 7
  c.addi a3, 1
  .endr
  j hot4

  .org 0x2408
hot4:
  .rept 7
  c.addi a4, 1
  .endr
  j hot5

  .org 0x2c0a
hot5:
  .rept 7
  c.addi a5, 1
  .endr
  j hot6

  .org 0x340c
hot6:
  .rept 7
  c.addi a0, 1
  .endr
  j hot7

  .org 0x3c0e
hot7:
  .rept 4
  c.addi a1, 1
  .endr
  c.addi s0, -1
  c.beqz s0, done
  j other

  .org 0x3c40
done:
  exit_ok

  # the ninth window of the set
  .org 0x4410
other:
  .rept 6
  c.addi a3, 1
  .endr
  j pad0

  # The ninth window's fill is written about as many cycles later as these
  # blocks of other sets take, so it replaces the least recently used way,
  # that of hot0, close to the cycle hot0 is due.
  .org 0x6000
pad0:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad1

  .org 0x6020
pad1:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad2

  .org 0x6040
pad2:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad3

  .org 0x6060
pad3:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad4

  .org 0x6080
pad4:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad5

  .org 0x60a0
pad5:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad6

  .org 0x60c0
pad6:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad7

  .org 0x60e0
pad7:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad8

  .org 0x6100
pad8:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad9

  .org 0x6120
pad9:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad10

  .org 0x6140
pad10:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad11

  .org 0x6160
pad11:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad12

  .org 0x6180
pad12:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j pad13

  .org 0x61a0
pad13:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  j hot0
