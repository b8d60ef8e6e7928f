/*
 * Loads that forward, and loads that wait for store data and replay, in
 * the same cycles as loads that miss. Each round stores a chain of three
 * nodes in warm lines and walks it at once, so every link's address comes
 * from forwarded data and its consumer wakes on a forwarded value. Four
 * loads of cold lines are placed before, inside and after the walk, and a
 * load that takes one byte from a store and the rest from a cold line
 * joins the first miss. Rounds vary which stores have late data and how
 * many independent instructions come before the walk.
 */
#include "dgf_test.h"

#define ROUNDS      12
#define COLD_LINES  512
#define NODE_BYTES  256
#define DIVIDEND    (0x3b9aca07 * 53)
#define DIVISOR     53

#define INIT(n)     ((0x0f1e2d3c4b5a6978 + (n) * 0x0101010101010101) ^ ((n) << 44))
#define VALUE(n)    (0x9e3779b97f4a7c15 * ((n) + 7))

#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

/* cold line k of round r, in an order that no stream or stride follows */
#define COLD_LINE(r, k) ((((r) * 4 + (k)) * 37) % COLD_LINES)
#define COLD_DWORD(r, k, dword) (COLD_LINE(r, k) * 8 + (dword))

.macro LATE_DATA reg
  add \reg, \reg, t5
  sub \reg, \reg, t5
.endm

.macro ROUND round, late, lead
  CHECK (\round * 16 + 1)
  la s0, nodes + \round * NODE_BYTES
  la s2, cold + COLD_LINE(\round, 0) * 64
  la s3, cold + COLD_LINE(\round, 1) * 64
  la s6, cold + COLD_LINE(\round, 2) * 64
  la s7, cold + COLD_LINE(\round, 3) * 64
  li t2, VALUE(\round)
  addi t0, s0, 64
  addi t1, s0, 128
  divu t5, s4, s5
  .if \late & 1
  LATE_DATA t0
  .endif
  .if \late & 2
  LATE_DATA t2
  .endif
  .if \late & 4
  LATE_DATA t1
  .endif

  ld a0, 0(s2)
  .rept \lead
  addi s8, s8, 1
  .endr

  /* store the chain and walk it */
  sd t0, 0(s0)
  sd t1, 64(s0)
  sd t2, 128(s0)
  ld a2, 0(s0)
  ld a1, 8(s3)
  ld a3, 0(a2)
  ld a4, 0(a3)
  add a5, a4, a0
  sb t2, 11(s2)
  ld a6, 8(s2)
  ld a7, 16(s6)
  xor s9, a4, a6
  ld s10, 24(s7)
  add s10, s10, a5

  /* results */
  EXPECT a0, INIT(COLD_DWORD(\round, 0, 0))
  EXPECT a1, INIT(COLD_DWORD(\round, 1, 1))
  addi t6, s0, 64
  bne a2, t6, dgf_fail
  addi t6, s0, 128
  bne a3, t6, dgf_fail
  EXPECT a4, VALUE(\round)
  EXPECT a5, VALUE(\round) + INIT(COLD_DWORD(\round, 0, 0))
  EXPECT a6, MERGE(INIT(COLD_DWORD(\round, 0, 1)), VALUE(\round), 1, 3)
  EXPECT a7, INIT(COLD_DWORD(\round, 2, 2))
  EXPECT s9, VALUE(\round) ^ MERGE(INIT(COLD_DWORD(\round, 0, 1)), VALUE(\round), 1, 3)
  EXPECT s10, INIT(COLD_DWORD(\round, 3, 3)) + VALUE(\round) + INIT(COLD_DWORD(\round, 0, 0))
.endm

  .text
  .globl main
main:
  li s4, DIVIDEND
  li s5, DIVISOR
  li s8, 0

  /* node lines in the cache, cold lines left alone */
  CHECK 1000
  la t0, nodes
  la t1, nodes_end
1:
  ld zero, 0(t0)
  addi t0, t0, 64
  bltu t0, t1, 1b
  fence

  ROUND 0, 0, 0
  ROUND 1, 1, 0
  ROUND 2, 2, 0
  ROUND 3, 3, 0
  ROUND 4, 4, 0
  ROUND 5, 7, 0
  ROUND 6, 0, 3
  ROUND 7, 1, 3
  ROUND 8, 2, 3
  ROUND 9, 5, 7
  ROUND 10, 6, 7
  ROUND 11, 7, 7

  /* the byte stores reached the cold lines */
  CHECK 1001
  fence
  la t0, cold + COLD_LINE(5, 0) * 64
  ld t1, 8(t0)
  EXPECT t1, MERGE(INIT(COLD_DWORD(5, 0, 1)), VALUE(5), 1, 3)
  PASS

  .data
  .balign 64
nodes:
  .zero ROUNDS * NODE_BYTES
nodes_end:
  .balign 4096
cold:
  .set n, 0
  .rept COLD_LINES * 8
  .dword INIT(n)
  .set n, n + 1
  .endr
