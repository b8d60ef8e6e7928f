/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 *
 * Split accesses run in the pipes without waiting for the ROB head, so
 * four of them behind two dependent divides finish under the divides. A
 * round of the divides and four split loads must therefore take at most
 * 9/8 of the cycles of the same round with aligned loads, and likewise for
 * four split stores. Split accesses that waited for the head would add
 * their own passes to every round. Each loop runs once to warm the caches
 * and the predictors, then once for the count from mcycle. The four counts
 * (aligned and split loads, aligned and split stores) go to the perf
 * register.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define ROUNDS 16

/* cycles of ROUNDS rounds of the divides and four accesses into rd */
.macro TIMED rd, a, b, c, d
  li s1, ROUNDS
  csrr s5, mcycle
1:
  LATE t3, zero
  add s3, s3, t3
  \a
  \b
  \c
  \d
  addi s1, s1, -1
  bnez s1, 1b
  csrr \rd, mcycle
  sub \rd, \rd, s5
.endm

.macro COMPARE a0_, a1_, a2_, a3_, b0_, b1_, b2_, b3_
  TIMED s6, "\a0_", "\a1_", "\a2_", "\a3_"
  TIMED s6, "\a0_", "\a1_", "\a2_", "\a3_"
  TIMED s7, "\b0_", "\b1_", "\b2_", "\b3_"
  TIMED s7, "\b0_", "\b1_", "\b2_", "\b3_"
  li t0, DGF_PERF
  sd s6, 0(t0)
  sd s7, 0(t0)
  /* fail if 8 * split > 9 * aligned */
  slli t0, s7, 3
  slli t1, s6, 3
  add t1, t1, s6
  bgtu t0, t1, dgf_fail
.endm

  .text
  .globl main
main:
  la s0, area
  li s2, 0x0102030405060708
  li s3, 0

  CHECK 1
  COMPARE "ld a1, 0(s0)", "ld a2, 16(s0)", "ld a3, 32(s0)", "ld a4, 48(s0)", \
          "ld a1, 3(s0)", "ld a2, 21(s0)", "ld a3, 61(s0)", "ld a4, 71(s0)"

  CHECK 2
  COMPARE "sd s2, 128(s0)", "sd s2, 144(s0)", "sd s2, 160(s0)", "sd s2, 176(s0)", \
          "sd s2, 133(s0)", "sd s2, 147(s0)", "sd s2, 189(s0)", "sd s2, 199(s0)"
  PASS

  .data
  .balign 64
area:
  .rept 32
  .dword 0x1122334455667788
  .endr
