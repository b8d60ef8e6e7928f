/*
 * A load right behind an SC or AMO to the same address must return memory:
 * the SC's data only when the SC succeeded, and the AMO's result rather
 * than its operand.
 */
#include "dgf_test.h"

  .text
  .globl main
main:
  la s0, words
  addi s1, s0, 0

  /* reservation used by one SC, so the next SC fails */
  CHECK 1
  li t0, 100
  sd t0, 0(s0)
  lr.d a0, (s0)
  li a1, 200
  sc.d t1, a1, (s0)
  li a2, 300
  sc.d t2, a2, (s1)
  ld a3, 0(s0)
  EXPECT a0, 100
  bnez t1, dgf_fail
  beqz t2, dgf_fail
  EXPECT a3, 200

  /* the same in words, read back by halves */
  CHECK 2
  li t0, 0x0102030405060708
  sd t0, 8(s0)
  addi s2, s0, 8
  lr.w a0, (s2)
  li a1, 0x11223344
  sc.w t1, a1, (s2)
  li a2, 0x55667788
  sc.w t2, a2, (s2)
  lw a3, 8(s0)
  lhu a4, 10(s0)
  ld a5, 8(s0)
  EXPECT a0, 0x05060708
  bnez t1, dgf_fail
  beqz t2, dgf_fail
  EXPECT a3, 0x11223344
  EXPECT a4, 0x1122
  EXPECT a5, 0x0102030411223344

  /* an SC with no reservation at all */
  CHECK 3
  li t0, 77
  sd t0, 16(s0)
  addi s2, s0, 16
  li a1, 88
  sc.d t1, a1, (s2)
  ld a2, 16(s0)
  beqz t1, dgf_fail
  EXPECT a2, 77

  /* an AMO then a load of its address */
  CHECK 4
  li t0, 1000
  sd t0, 24(s0)
  addi s2, s0, 24
  li a1, 234
  amoadd.d a0, a1, (s2)
  ld a2, 24(s0)
  amoadd.d zero, a1, (s2)
  ld a3, 0(s2)
  EXPECT a0, 1000
  EXPECT a2, 1234
  EXPECT a3, 1468

  /* a store, an AMO on it, loads of both halves */
  CHECK 5
  li t0, 5
  sd t0, 32(s0)
  addi s2, s0, 32
  li a1, 7
  amoadd.d a0, a1, (s2)
  ld a2, 32(s0)
  li t0, 0x40
  sw t0, 36(s0)
  li a1, 0x300
  addi s3, s0, 36
  amoor.w a3, a1, (s3)
  lw a4, 36(s0)
  lw a5, 32(s0)
  EXPECT a0, 5
  EXPECT a2, 12
  EXPECT a3, 0x40
  EXPECT a4, 0x340
  EXPECT a5, 12

  /* the other operations, each followed by a load */
  CHECK 6
  addi s2, s0, 40
  li t0, 0xf0f0
  sd t0, 0(s2)
  li a1, 0x1234
  amoswap.d a0, a1, (s2)
  ld a2, 0(s2)
  EXPECT a0, 0xf0f0
  EXPECT a2, 0x1234
  CHECK 7
  li a1, 0xff00
  amoxor.d a0, a1, (s2)
  ld a2, 0(s2)
  EXPECT a0, 0x1234
  EXPECT a2, 0xed34
  CHECK 8
  li a1, 0x0ff0
  amoand.d a0, a1, (s2)
  ld a2, 0(s2)
  EXPECT a0, 0xed34
  EXPECT a2, 0x0d30
  CHECK 9
  li a1, -5
  amomax.d a0, a1, (s2)
  ld a2, 0(s2)
  EXPECT a2, 0x0d30
  amomin.d a0, a1, (s2)
  ld a2, 0(s2)
  EXPECT a0, 0x0d30
  EXPECT a2, -5
  CHECK 10
  li a1, 9
  amomaxu.d a0, a1, (s2)
  ld a2, 0(s2)
  EXPECT a2, -5
  amominu.w a0, a1, (s2)
  lw a2, 0(s2)
  lw a3, 4(s2)
  EXPECT a0, -5
  EXPECT a2, 9
  EXPECT a3, -1

  /* a successful SC, then a load of the new value */
  CHECK 11
  addi s2, s0, 48
  li t0, 3
  sd t0, 0(s2)
  lr.d a0, (s2)
  addi a0, a0, 4
  sc.d t1, a0, (s2)
  ld a2, 0(s2)
  bnez t1, dgf_fail
  EXPECT a2, 7

  /* an AMO result feeding a load address */
  CHECK 12
  addi s2, s0, 56
  sd s0, 0(s2)
  li a1, 48
  amoadd.d a0, a1, (s2)
  ld a2, 0(s2)
  ld a3, 0(a2)
  EXPECT a3, 7
  bne a0, s0, dgf_fail

  PASS

  .data
  .balign 64
words:
  .zero 64
