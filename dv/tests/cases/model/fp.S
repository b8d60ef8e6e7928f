#include "model_test.h"

  TEST_START

  li s4, 0
rounding:
  csrw frm, s4
  la s0, dvalues
  la s5, svalues
  li s1, 14
outer:
  fld f0, 0(s0)
  flw f10, 0(s5)
  la s2, dvalues
  la s6, svalues
  li s3, 14
inner:
  fld f1, 0(s2)
  flw f11, 0(s6)
  fadd.d f2, f0, f1
  fsub.d f2, f0, f1
  fmul.d f2, f0, f1
  fdiv.d f2, f0, f1
  fmadd.d f2, f0, f1, f0
  fmsub.d f2, f0, f1, f1
  fnmadd.d f2, f1, f1, f0
  fnmsub.d f2, f0, f0, f1
  fmin.d f2, f0, f1
  fmax.d f2, f0, f1
  fsgnj.d f2, f0, f1
  fsgnjn.d f2, f0, f1
  fsgnjx.d f2, f0, f1
  feq.d a2, f0, f1
  flt.d a2, f0, f1
  fle.d a2, f0, f1
  fadd.s f12, f10, f11
  fsub.s f12, f10, f11
  fmul.s f12, f10, f11
  fdiv.s f12, f10, f11
  fmadd.s f12, f10, f11, f10
  fmsub.s f12, f10, f11, f11
  fnmadd.s f12, f11, f11, f10
  fnmsub.s f12, f10, f10, f11
  fmin.s f12, f10, f11
  fmax.s f12, f10, f11
  fsgnj.s f12, f10, f11
  fsgnjn.s f12, f10, f11
  fsgnjx.s f12, f10, f11
  feq.s a2, f10, f11
  flt.s a2, f10, f11
  fle.s a2, f10, f11
  csrr a3, fflags
  csrw fflags, zero
  addi s2, s2, 8
  addi s6, s6, 4
  addi s3, s3, -1
  bnez s3, inner

  fsqrt.d f2, f0
  fsqrt.s f12, f10
  fclass.d a2, f0
  fclass.s a2, f10
  fcvt.s.d f12, f0
  fcvt.d.s f2, f10
  fcvt.w.d a2, f0
  fcvt.wu.d a2, f0
  fcvt.l.d a2, f0
  fcvt.lu.d a2, f0
  fcvt.w.s a2, f10
  fcvt.wu.s a2, f10
  fcvt.l.s a2, f10
  fcvt.lu.s a2, f10
  fcvt.w.d a2, f0, rtz
  fcvt.l.s a2, f10, rmm
  fmv.x.d a2, f0
  fmv.x.w a2, f10
  ld a4, 0(s0)
  fcvt.d.l f3, a4
  fcvt.d.lu f3, a4
  fcvt.d.w f3, a4
  fcvt.d.wu f3, a4
  fcvt.s.l f13, a4
  fcvt.s.lu f13, a4
  fcvt.s.w f13, a4
  fcvt.s.wu f13, a4
  fcvt.s.l f13, a4, rup
  fcvt.s.lu f13, a4, rdn
  fmv.w.x f13, a4
  fmv.d.x f13, a4
  fadd.s f14, f13, f13
  fadd.d f4, f0, f0, rtz
  fmul.s f14, f10, f10, rmm
  csrr a3, fcsr
  csrw fflags, zero
  addi s0, s0, 8
  addi s5, s5, 4
  addi s1, s1, -1
  bnez s1, outer

  addi s4, s4, 1
  li t0, 5
  bne s4, t0, rounding

  # loads, stores and compressed forms
  la s0, buffer
  fsd f2, 0(s0)
  fsw f12, 8(s0)
  c.fsd f10, 16(s0)
  c.fld f9, 16(s0)
  addi sp, s0, 64
  c.fsdsp f11, 0(sp)
  c.fldsp f8, 0(sp)
  csrwi fcsr, 0x1f
  csrrci a0, fflags, 3
  csrrsi a0, frm, 2
  csrrw a0, fcsr, zero

  # invalid frm and fp off are illegal
  csrwi frm, 5
  fadd.d f2, f0, f1
  fadd.d f2, f0, f1, rne
  li t0, 0x6000
  csrc mstatus, t0
  fadd.d f2, f0, f1
  csrr a0, fcsr
  fld f2, 0(s0)
  csrs mstatus, t0

  TEST_PASS
  TEST_HANDLERS

  .data
  .balign 8
dvalues:
  .dword 0x0000000000000000, 0x8000000000000000, 0x3ff0000000000000
  .dword 0xbff8000000000000, 0x7ff0000000000000, 0xfff0000000000000
  .dword 0x7ff8000000000000, 0x7ff0000000000001, 0x0000000000000001
  .dword 0x000fffffffffffff, 0x0010000000000000, 0x7fefffffffffffff
  .dword 0x43e0000000000000, 0x3fb999999999999a
svalues:
  .word 0x00000000, 0x80000000, 0x3f800000, 0xbfc00000, 0x7f800000
  .word 0xff800000, 0x7fc00000, 0x7f800001, 0x00000001, 0x007fffff
  .word 0x00800000, 0x7f7fffff, 0x5f000000, 0x3dcccccd
buffer:
  .zero 256
