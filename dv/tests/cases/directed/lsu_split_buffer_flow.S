/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 *
 * Twelve split loads back to back on one late base register, so the LD
 * issue queue is full of them when the base wakes and they issue one a
 * cycle against the four split buffers. Two older stores write dwords
 * that some of the loads read, one with data behind a divide in half the
 * rounds, so a load keeps one half while it waits for the other. The
 * round's lines are cold in odd rounds, so halves also miss. Every load
 * feeds an add of one running sum, which wakes on the replay that
 * completes each load.
 */
#include "dgf_test.h"

#define ROUNDS      8
#define LOADS       12
#define DWORDS      16
#define DIVIDEND    (0x3b9aca07 * 71)
#define DIVISOR     71
#define QUOTIENT    0x3b9aca07

#define INIT(n)     ((0x2718281828459045 + (n) * 0x0803050201070409) ^ ((n) << 36))
#define VALUE(r)    (0x9e3779b97f4a7c15 * ((r) + 13))
#define SECOND(r)   (VALUE(r) ^ 0x5a5aa5a5c3c33c3c)

#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

.macro DWORD_AFTER round, j, name
  .set \name, INIT((\round) * DWORDS + (\j))
  .if (\j) == 2
  .set \name, VALUE(\round)
  .elseif (\j) == 5
  .set \name, MERGE(\name, SECOND(\round), 4, 4)
  .endif
.endm

.macro SPLIT_ADD round, index
  .set kind, ((\index) + (\round)) % 3
  .if kind == 0
  .set size, 8
  .set offset, 1 + ((\index) * 3 + (\round)) % 7
  .elseif kind == 1
  .set size, 4
  .set offset, 5 + ((\index) + (\round)) % 3
  .else
  .set size, 2
  .set offset, 7
  .endif
  DWORD_AFTER \round, \index, lower
  DWORD_AFTER \round, (\index + 1), upper
  .set loaded, (((lower >> (8 * offset)) & LANES(8 - offset, 0)) | (upper << (64 - 8 * offset))) & LANES(size, 0)
  .if size == 8
  ld a6, (8 * (\index) + offset)(s7)
  .elseif size == 4
  lw a6, (8 * (\index) + offset)(s7)
  .set loaded, (loaded ^ 0x80000000) - 0x80000000
  .else
  lh a6, (8 * (\index) + offset)(s7)
  .set loaded, (loaded ^ 0x8000) - 0x8000
  .endif
  add s8, s8, a6
  .set sum, sum + loaded
.endm

.macro ROUND round, late
  CHECK (\round + 1)
  la s0, area + (\round) * DWORDS * 8
  li a0, VALUE(\round)
  li a1, SECOND(\round)
  li s8, 0

  /* late base, and late data in some rounds */
  divu t0, s4, s5
  sub t0, t0, s6
  add s7, s0, t0
  .if \late
  divu t5, s4, s5
  divu t5, t5, s5
  add a0, a0, t5
  sub a0, a0, t5
  .endif
  sd a0, 16(s0)
  sw a1, 44(s0)

  .set sum, 0
  .set index, 0
  .rept LOADS
  SPLIT_ADD \round, index
  .set index, index + 1
  .endr
  EXPECT s8, sum
.endm

  .text
  .globl main
main:
  li s4, DIVIDEND
  li s5, DIVISOR
  li s6, QUOTIENT

  /* even rounds start warm */
  CHECK 1000
  .irp round, 0, 2, 4, 6
  la t0, area + \round * DWORDS * 8
  ld zero, 0(t0)
  ld zero, 64(t0)
  .endr
  fence

  ROUND 0, 0
  ROUND 1, 0
  ROUND 2, 1
  ROUND 3, 1
  ROUND 4, 0
  ROUND 5, 1
  ROUND 6, 1
  ROUND 7, 0
  PASS

  .data
  .balign 64
area:
  .set n, 0
  .rept ROUNDS * DWORDS
  .dword INIT(n)
  .set n, n + 1
  .endr
