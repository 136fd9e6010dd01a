# Mixed integer, multiply, floating-point, CSR, memory and control code
  .include "exit.inc"
  .text
  .globl _start
_start:
  nop
  la s1, buffer
  li s0, 20
  li t0, 3
  fcvt.d.l ft0, t0
  fcvt.s.w ft1, t0
loop:
  mul t1, t0, s0
  divu t2, t1, t0
  remw t3, t1, t0
  mulhu t4, t1, t2
  fadd.d ft2, ft0, ft0
  fmadd.d ft3, ft2, ft0, ft0
  fmul.s ft4, ft1, ft1
  fsgnjx.d ft5, ft3, ft2
  fmin.s ft6, ft4, ft1
  feq.d t5, ft2, ft3
  fclass.d t6, ft3
  fcvt.w.d a0, ft3, rtz
  fmv.x.d a1, ft2
  fmv.d.x ft7, a1
  fsqrt.d fa0, ft2
  fsd ft3, 0(s1)
  fld fa1, 0(s1)
  c.fsd fa1, 8(s1)
  c.fld fa2, 8(s1)
  sd t1, 16(s1)
  c.sd a4, 24(s1)
  c.ld a2, 24(s1)
  lw a3, 16(s1)
  lbu a4, 17(s1)
  sh a4, 32(s1)
  csrr a5, fcsr
  csrrwi a6, frm, 0
  csrrs zero, fflags, zero
  fence
  fence rw, rw
  andi a5, s0, 1
  c.beqz a5, 1f
  call leaf
1:
  c.li t0, 3
  addi s0, s0, -1
  bnez s0, loop
  exit_ok
leaf:
  c.addi16sp sp, -32
  c.sdsp ra, 8(sp)
  c.ldsp ra, 8(sp)
  c.addi16sp sp, 32
  ret

  .data
  .balign 16
buffer:
  .zero 64
