#include "model_test.h"

  TEST_START

  la s0, values
  li s1, 12
outer:
  ld a0, 0(s0)
  la s2, values
  li s3, 12
inner:
  ld a1, 0(s2)
  add a2, a0, a1
  sub a2, a0, a1
  sll a2, a0, a1
  slt a2, a0, a1
  sltu a2, a0, a1
  xor a2, a0, a1
  srl a2, a0, a1
  sra a2, a0, a1
  or a2, a0, a1
  and a2, a0, a1
  addw a2, a0, a1
  subw a2, a0, a1
  sllw a2, a0, a1
  srlw a2, a0, a1
  sraw a2, a0, a1
  mul a2, a0, a1
  mulh a2, a0, a1
  mulhsu a2, a0, a1
  mulhu a2, a0, a1
  mulw a2, a0, a1
  div a2, a0, a1
  divu a2, a0, a1
  rem a2, a0, a1
  remu a2, a0, a1
  divw a2, a0, a1
  divuw a2, a0, a1
  remw a2, a0, a1
  remuw a2, a0, a1
  sh1add a2, a0, a1
  sh2add a2, a0, a1
  sh3add a2, a0, a1
  add.uw a2, a0, a1
  sh1add.uw a2, a0, a1
  sh2add.uw a2, a0, a1
  sh3add.uw a2, a0, a1
  andn a2, a0, a1
  orn a2, a0, a1
  xnor a2, a0, a1
  min a2, a0, a1
  minu a2, a0, a1
  max a2, a0, a1
  maxu a2, a0, a1
  rol a2, a0, a1
  ror a2, a0, a1
  rolw a2, a0, a1
  rorw a2, a0, a1
  beq a0, a1, 1f
  addi a3, a3, 1
1:
  bne a0, a1, 1f
  addi a3, a3, 1
1:
  blt a0, a1, 1f
  addi a3, a3, 1
1:
  bge a0, a1, 1f
  addi a3, a3, 1
1:
  bltu a0, a1, 1f
  addi a3, a3, 1
1:
  bgeu a0, a1, 1f
  addi a3, a3, 1
1:
  addi s2, s2, 8
  addi s3, s3, -1
  bnez s3, inner

  addi a2, a0, -2048
  slti a2, a0, 5
  sltiu a2, a0, -1
  xori a2, a0, 0x555
  ori a2, a0, -7
  andi a2, a0, 0x3f0
  slli a2, a0, 63
  srli a2, a0, 17
  srai a2, a0, 33
  addiw a2, a0, 2047
  slliw a2, a0, 31
  srliw a2, a0, 7
  sraiw a2, a0, 19
  slli.uw a2, a0, 5
  clz a2, a0
  ctz a2, a0
  cpop a2, a0
  clzw a2, a0
  ctzw a2, a0
  cpopw a2, a0
  sext.b a2, a0
  sext.h a2, a0
  zext.h a2, a0
  rori a2, a0, 13
  roriw a2, a0, 9
  orc.b a2, a0
  rev8 a2, a0
  c.addi a0, -3
  c.slli a0, 3
  c.srli a0, 1
  c.srai a0, 2
  c.andi a0, 9
  c.addiw a0, 1
  addi s0, s0, 8
  addi s1, s1, -1
  bnez s1, outer

  # memory widths, signed and unsigned
  la s0, buffer
  li a0, 0x8877665544332211
  sd a0, 0(s0)
  sw a0, 8(s0)
  sh a0, 12(s0)
  sb a0, 14(s0)
  lb a1, 7(s0)
  lbu a1, 7(s0)
  lh a1, 6(s0)
  lhu a1, 6(s0)
  lw a1, 4(s0)
  lwu a1, 4(s0)
  ld a1, 8(s0)
  c.ld a2, 0(s0)
  c.lw a2, 4(s0)
  c.sd a2, 16(s0)
  c.sw a2, 24(s0)
  addi sp, s0, 64
  c.sdsp a0, 0(sp)
  c.ldsp a4, 0(sp)
  c.swsp a0, 8(sp)
  c.lwsp a4, 8(sp)
  c.addi16sp sp, -32
  c.addi4spn a5, sp, 16
  c.lui a5, 0x1f
  c.li a5, -9
  c.mv a4, a5
  c.add a4, a5
  c.sub a4, a0
  c.xor a4, a0
  c.or a4, a0
  c.and a4, a0
  c.subw a4, a0
  c.addw a4, a0
  lui a3, 0xfffff
  auipc a3, 0x12345
  jal ra, 1f
1:
  la t0, 2f
  jalr ra, 0(t0)
2:
  la t0, 3f
  c.jalr t0
3:
  la t0, 4f
  c.jr t0
4:
  c.beqz a5, 5f
  c.bnez a5, 5f
5:
  c.j 6f
6:
  fence
  fence.i
  fence rw, w

  TEST_PASS
  TEST_HANDLERS

  .data
  .balign 8
values:
  .dword 0, 1, -1, 2, 0x7fffffffffffffff, 0x8000000000000000
  .dword 0xffffffff, 0x80000000, 0x7fffffff, 63, 0x123456789abcdef0, -3
buffer:
  .zero 256
