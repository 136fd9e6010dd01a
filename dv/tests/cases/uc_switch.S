# A loop whose block at 0xfe0 owns an instruction across a page boundary,
# which is never cached, so every iteration switches path twice. A random
# branch ahead of it redirects often, so many switches start from an empty queue.
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  li s1, 0xace1
  li s2, 0xb400
  li s0, 500
  j loop

  .org 0xf80
loop:
  srli t0, s1, 1
  andi t1, s1, 1
  neg t1, t1
  and t1, t1, s2
  xor s1, t0, t1
  andi t3, s1, 1
  beqz t3, 1f
  c.addi a5, 1
  c.j fast
1:
  c.addi a4, 1
  c.j fast

  .org 0xfc0
fast:
  .option push
  .option norvc
  addi t4, t4, 1
  addi t5, t5, 2
  addi t6, t6, 3
  xori a6, a6, 4
  addi a7, a7, 5
  addi t4, t4, 6
  addi t5, t5, 7
  addi t6, t6, 8
  addi a6, a6, 9
  addi a7, a7, 10
  addi t4, t4, 11
  addi t5, t5, 12
  addi t6, t6, 13
  xori a6, a6, 14
  addi a7, a7, 15
  .option pop
  c.addi a3, 1
  addi t0, t0, 1000
  addi t1, t1, 1000
  c.addi a2, 1
  xori t2, t2, 77
  c.addi a3, 1
  c.addi s0, -1
  c.bnez s0, loop
  exit_ok
