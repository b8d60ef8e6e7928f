/*
 * A store's line is filled through the L2's fill buffer while the D-cache
 * dirties it, evicts it and writes it back; the line is then read again.
 * Each round stores to a line that no cache holds, starts six other line
 * misses beside it, and after a delay of 0 to 23 multiplies loads sixteen
 * lines of the store's D-cache set, which the L2 already holds, so that
 * the dirty line is evicted while its fill may still wait for a bank. The
 * rounds sweep the delay. Every line is read back at the end of its round
 * and again after all rounds; the reference model checks the data.
 */
#include "dgf_test.h"

#define ROUNDS       48
#define DELAYS       24
#define EVICTORS     16
#define KEEPERS      8
#define NOISE        6
#define WAY_BYTES    0x1000
#define LINE_BYTES   64
#define STORE_BASE   0x88000000
#define EVICT_BASE   0x88400000
#define KEEP_BASE    0x88800000
#define NOISE_BASE   0x88c00000
#define NOISE_STRIDE 0x10000
#define PATTERN      0x5a5a0f0f00000000

/* reg = value of round r */
.macro VALUE reg, r
  li \reg, PATTERN
  xor \reg, \reg, \r
.endm

  .text
  .globl main
main:
  li s10, 1

  /* the L2 holds every evictor; the D-cache set holds the keepers */
  CHECK 1
  li s1, 0
1:
  slli t0, s1, 6
  li t1, EVICT_BASE
  add t1, t1, t0
  li t2, EVICTORS
2:
  ld t5, 0(t1)
  li t3, WAY_BYTES
  add t1, t1, t3
  addi t2, t2, -1
  bnez t2, 2b
  li t1, KEEP_BASE
  add t1, t1, t0
  li t2, KEEPERS
3:
  ld t5, 0(t1)
  li t3, WAY_BYTES
  add t1, t1, t3
  addi t2, t2, -1
  bnez t2, 3b
  addi s1, s1, 1
  li t0, ROUNDS
  bltu s1, t0, 1b
  fence

  CHECK 2
  li s1, 0
round:
  slli t0, s1, 6
  li s2, STORE_BASE
  add s2, s2, t0
  li s3, EVICT_BASE
  add s3, s3, t0
  li t1, NOISE_STRIDE
  mul t1, t1, s1
  li s4, NOISE_BASE
  add s4, s4, t1
  li t1, DELAYS
  remu s5, s1, t1
  VALUE s6, s1

  /* the store, then misses to other sets */
  sd s6, 0(s2)
  .irp j, 0, 1, 2, 3, 4, 5
  addi t1, s1, 32 + \j
  andi t1, t1, 63
  slli t1, t1, 6
  add t1, t1, s4
  ld t5, 0(t1)
  .endr

  /* a chain of s5 multiplies ahead of the evictors' addresses */
  la t2, chain_end
  slli t3, s5, 2
  sub t2, t2, t3
  li t4, 1
  jr t2
  .option push
  .option norvc
  .rept DELAYS
  mul t4, t4, s10
  .endr
  .option pop
chain_end:
  addi t4, t4, -1
  add t1, s3, t4
  li t3, WAY_BYTES
  .rept EVICTORS
  ld t5, 0(t1)
  add t1, t1, t3
  .endr
  fence

  ld t0, 0(s2)
  bne t0, s6, dgf_fail
  addi s1, s1, 1
  li t0, ROUNDS
  bltu s1, t0, round

  /* every line again */
  CHECK 3
  li s1, 0
1:
  slli t0, s1, 6
  li s2, STORE_BASE
  add s2, s2, t0
  VALUE s6, s1
  ld t0, 0(s2)
  bne t0, s6, dgf_fail
  addi s1, s1, 1
  li t0, ROUNDS
  bltu s1, t0, 1b
  PASS
