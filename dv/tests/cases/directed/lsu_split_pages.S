/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 *
 * Split stores compete for the two upper-page registers. The oldest store
 * crosses a page and its address comes from two divides, so it is the
 * frontier while three younger stores cross other pages with their
 * addresses ready. A younger store may take a register only while both
 * are free, so the frontier finds the last one, and a register is held
 * until its store's upper write lands. Each round crosses the page
 * boundaries at the next offset, and loads of the bytes around each
 * boundary follow.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define ROUNDS 7

  .text
  .globl main
main:
  CHECK 1
  la s1, pages
  li t0, 4096 - 7
  add s1, s1, t0
  li s2, 0x0102030405060708
  li s4, ROUNDS

1:
  LATE t3, s1
  sd s2, 0(t3)
  li t0, 4096
  add t1, s1, t0
  sd s2, 0(t1)
  add t1, t1, t0
  sd s2, 0(t1)
  add t1, t1, t0
  sd s2, 0(t1)
  addi s2, s2, 0x111
  addi s1, s1, 1
  addi s4, s4, -1
  bnez s4, 1b

  /* the bytes around each boundary */
  la s1, pages
  li s3, 0
  li s4, 4
2:
  li t0, 4096
  add s1, s1, t0
  ld a0, -8(s1)
  ld a1, 0(s1)
  add s3, s3, a0
  add s3, s3, a1
  addi s4, s4, -1
  bnez s4, 2b
  la t0, result
  sd s3, 0(t0)
  PASS

  .bss
  .align 12
pages:
  .zero 5 * 4096
result:
  .zero 8
