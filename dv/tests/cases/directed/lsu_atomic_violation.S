/*
 * Runs on the core testbench only, because it reads the programmable
 * counters.
 *
 * An AMO or an SC whose address comes late, then a younger load of the
 * same bytes with its address ready. The load passes over the atomic while
 * its address is unknown, so the atomic's own address search must mark
 * the load, which then returns the atomic's result after the flush.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define START  0x0123456789abcdef
#define ADDEND 0x1111
#define SC_TRIES 16

  .text
  .globl main
main:
  COUNT_EVENTS EVENT_VIOLATION, 0, 0, 0, 0, 0
  la s0, target
  li t0, START
  sd t0, 0(s0)
  fence

  /* amoadd.d */
  CHECK 1
  li s3, ADDEND
  LATE a0, s0
  amoadd.d a2, s3, (a0)
  ld a1, 0(s0)
  li t0, START
  bne a2, t0, dgf_fail
  li t0, START + ADDEND
  bne a1, t0, dgf_fail

  /* amoswap.w, read back by a word load */
  CHECK 2
  li s3, 0x76543210
  LATE a0, s0
  amoswap.w a2, s3, (a0)
  lw a1, 0(s0)
  bne a1, s3, dgf_fail

  /* sc.d, retried until it succeeds */
  CHECK 3
  li s1, SC_TRIES
  li s3, 0x0fedcba987654321
1:
  beqz s1, dgf_fail
  addi s1, s1, -1
  lr.d t0, (s0)
  LATE a0, s0
  sc.d a2, s3, (a0)
  ld a1, 0(s0)
  bnez a2, 1b
  bne a1, s3, dgf_fail

  CHECK 4
  csrr t0, mhpmcounter3
  li t1, 2
  bltu t0, t1, dgf_fail
  PASS

  .data
  .balign 64
target:
  .dword 0
