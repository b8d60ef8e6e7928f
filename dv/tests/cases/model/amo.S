#include "model_test.h"

  TEST_START

  la s0, cells
  addi s1, s0, 8
  addi s2, s0, 64
  li a0, -5
  li a1, 0x7fffffff80000001
  sd a1, 0(s0)
  sd a1, (s1)
  amoswap.d a2, a0, (s0)
  amoadd.d a2, a1, (s0)
  amoxor.d a2, a1, (s0)
  amoand.d a2, a0, (s0)
  amoor.d a2, a1, (s0)
  amomin.d a2, a0, (s0)
  amomax.d a2, a1, (s0)
  amominu.d a2, a0, (s0)
  amomaxu.d.aqrl a2, a1, (s0)
  amoswap.w a2, a0, (s1)
  amoadd.w a2, a1, (s1)
  amoxor.w a2, a1, (s1)
  amoand.w a2, a0, (s1)
  amoor.w a2, a1, (s1)
  amomin.w a2, a0, (s1)
  amomax.w a2, a1, (s1)
  amominu.w a2, a0, (s1)
  amomaxu.w a2, a1, (s1)

  # reservation: success, failure without lr, other line, cleared by a trap
  lr.d a2, (s0)
  sc.d a3, a1, (s0)
  sc.d a3, a1, (s0)
  lr.w a2, (s1)
  sc.w a3, a1, (s1)
  lr.d a2, (s0)
  sc.d a3, a1, (s2)
  lr.d a2, (s0)
  ecall
  sc.d a3, a1, (s0)
  lr.d.aq a2, (s0)
  sd a0, (s1)
  sc.d.rl a3, a1, (s0)

  # misaligned atomics and atomics to i/o fault
  addi a4, s0, 4
  lr.d a2, (a4)
  sc.d a3, a1, (a4)
  amoadd.d a2, a1, (a4)
  TEST_PASS
  TEST_HANDLERS

  .data
  .balign 64
cells:
  .zero 256
