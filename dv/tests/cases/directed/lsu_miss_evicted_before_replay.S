/*
 * A missed load waits for the refill of its line to complete and then
 * reissues. With ten lines of one set in use, another refill can evict the
 * line again before the load reaches the cache, and the load must miss
 * again and wait for the next refill rather than wait for a line that will
 * never come back by itself.
 *
 * For each of eight sets, ten lines at a 4 KiB stride are written with
 * known values and fenced. Then all ten, with a second dword of line A, are
 * loaded together in every round of a loop, so that every load misses and
 * every refill evicts a line that a load is waiting for. Each value is
 * checked. A hang shows as a time-out.
 */
#include "dgf_test.h"

#define WAY_STRIDE  4096
#define LINE_BYTES  64
#define LINES       10
#define ROUNDS      12

/* first dword of a line in a set, the second holds its complement */
#define PATTERN(line, set) (0x6b8b4567327b23c6 ^ ((line) << 20) ^ ((set) << 8) ^ ((line) * (set)))

/* dword of the lines used in a set */
#define DWORD_OFFSET(set) ((set) * LINE_BYTES + 16 * ((set) % 4))

.macro SET number, set
  CHECK \number
  li t0, DWORD_OFFSET(\set)
  add s1, s0, t0
  li t1, WAY_STRIDE
  add s2, s1, t1
  add s3, s2, t1
  add s4, s3, t1
  add s5, s4, t1
  add s6, s5, t1
  add s7, s6, t1
  add s8, s7, t1
  add s9, s8, t1
  add s10, s9, t1

  /* known contents */
  .set line, 0
  .irp base, s1, s2, s3, s4, s5, s6, s7, s8, s9, s10
  li t0, PATTERN(line, \set)
  sd t0, 0(\base)
  not t0, t0
  sd t0, 8(\base)
  .set line, line + 1
  .endr
  fence

  /* all lines at once, round after round */
  li t1, ROUNDS
1:
  ld a0, 0(s1)
  ld a1, 0(s2)
  ld a2, 0(s3)
  ld a3, 0(s4)
  ld a4, 0(s5)
  ld a5, 0(s6)
  ld a6, 0(s7)
  ld a7, 0(s8)
  ld t2, 0(s9)
  ld t3, 0(s10)
  ld t4, 8(s1)
  .set line, 0
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7, t2, t3
  li t6, PATTERN(line, \set)
  bne \reg, t6, dgf_fail
  .set line, line + 1
  .endr
  li t6, ~PATTERN(0, \set)
  bne t4, t6, dgf_fail
  addi t1, t1, -1
  bnez t1, 1b
.endm

  .text
  .globl main
main:
  la s0, evict_lines
  .irp set, 0, 1, 2, 3, 4, 5, 6, 7
  SET (\set + 1), (\set * 5)
  .endr
  PASS

  .section .noinit, "aw", @nobits
  .balign WAY_STRIDE
evict_lines:
  .zero LINES * WAY_STRIDE
