/*
 * A full LD issue queue that drains one load a cycle while dispatch fills
 * it again. Each round holds 24 loads on one late base register, so the
 * queue fills and dispatch stalls, and the base then wakes all of them at
 * once. Older stores with ready addresses write six dwords of the round's
 * lines, two of them with data behind a divide, so loads of those bytes
 * forward or wait for the data while their neighbours read the cache.
 * Every load feeds an add of one running sum, whose consumers wake on
 * forwarded and cached data alike.
 */
#include "dgf_test.h"

#define ROUNDS      8
#define LOADS       24
#define DWORDS      16
#define DIVIDEND    (0x3b9aca07 * 67)
#define DIVISOR     67
#define QUOTIENT    0x3b9aca07

#define INIT(n)     ((0x1827364554637281 + (n) * 0x0102040810204081) ^ ((n) << 40))
#define VALUE(r, j) (0x9e3779b97f4a7c15 * ((r) * 16 + (j) + 5))

#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

/* dword j of round r after the round's stores */
.macro DWORD_AFTER round, j
  .set word, INIT((\round) * DWORDS + (\j))
  .if (((\j) & 1) == 0) && ((\j) <= 10)
  .if ((\j) % 4) == 0
  .set word, VALUE(\round, \j)
  .else
  .set word, MERGE(word, VALUE(\round, \j), 4, 0)
  .endif
  .endif
.endm

.macro LOAD_ADD round, index
  .set j, (5 * (\index) + (\round)) % DWORDS
  .set kind, ((\index) + (\round)) % 4
  DWORD_AFTER \round, j
  .if kind == 0
  ld a6, (8 * j)(s7)
  .set loaded, word
  .elseif kind == 1
  lw a6, (8 * j + 4)(s7)
  .set loaded, (((word >> 32) & 0xffffffff) ^ 0x80000000) - 0x80000000
  .elseif kind == 2
  lhu a6, (8 * j + 2)(s7)
  .set loaded, (word >> 16) & 0xffff
  .else
  lb a6, (8 * j + 1)(s7)
  .set loaded, (((word >> 8) & 0xff) ^ 0x80) - 0x80
  .endif
  add s8, s8, a6
  .set sum, sum + loaded
.endm

.macro ROUND round, divides
  CHECK (\round + 1)
  la s0, area + (\round) * DWORDS * 8
  li a0, VALUE(\round, 0)
  li a1, VALUE(\round, 2)
  li a2, VALUE(\round, 4)
  li a3, VALUE(\round, 6)
  li a4, VALUE(\round, 8)
  li a5, VALUE(\round, 10)
  li s8, 0

  /* late base, then late data for two stores */
  divu t0, s4, s5
  .if \divides > 1
  divu t0, t0, s6
  addi t0, t0, -1
  .else
  sub t0, t0, s6
  .endif
  add s7, s0, t0
  divu t5, s4, s5
  add a2, a2, t5
  sub a2, a2, t5
  add a5, a5, t5
  sub a5, a5, t5

  sd a0, 0(s0)
  sw a1, 16(s0)
  sd a2, 32(s0)
  sw a3, 48(s0)
  sd a4, 64(s0)
  sw a5, 80(s0)

  .set sum, 0
  .set index, 0
  .rept LOADS
  LOAD_ADD \round, index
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

  CHECK 1000
  la t0, area
  la t1, area_end
1:
  ld zero, 0(t0)
  addi t0, t0, 64
  bltu t0, t1, 1b
  fence

  ROUND 0, 1
  ROUND 1, 2
  ROUND 2, 1
  ROUND 3, 2
  ROUND 4, 1
  ROUND 5, 2
  ROUND 6, 1
  ROUND 7, 2
  PASS

  .data
  .balign 64
area:
  .set n, 0
  .rept ROUNDS * DWORDS
  .dword INIT(n)
  .set n, n + 1
  .endr
area_end:
