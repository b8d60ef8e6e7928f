/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 *
 * Split loads compete for the four split buffers. The oldest load is split
 * and its address comes from two divides, so it issues last. A store of
 * its result follows it, and then five split loads whose upper doubleword
 * is the stored one. Each of them finishes its lower half, keeps it in a
 * buffer and waits for the store's data, which needs the oldest load. The
 * last free buffer must stay for the oldest load, or no load can finish.
 * Each round moves the oldest load by one byte, and the reference model
 * checks every loaded value.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define ROUNDS 7

  .text
  .globl main
main:
  CHECK 1
  la s1, source
  la s2, target
  li t0, 0x1122334455667788
  sd t0, 0(s1)
  sd t0, 8(s1)
  li t0, 0x0f0e0d0c0b0a0908
  sd t0, 0(s2)
  sd t0, 8(s2)
  li s4, ROUNDS
  li s3, 0

1:
  LATE t3, s1
  ld a0, 1(t3)
  sd a0, 8(s2)
  ld a1, 4(s2)
  lw a2, 6(s2)
  lh a3, 7(s2)
  ld a4, 1(s2)
  ld a5, 3(s2)
  add s3, s3, a1
  add s3, s3, a2
  add s3, s3, a3
  add s3, s3, a4
  add s3, s3, a5
  addi s1, s1, 1
  addi s4, s4, -1
  bnez s4, 1b

  la t0, result
  sd s3, 0(t0)
  PASS

  .data
  .align 6
source:
  .zero 64
  .align 6
target:
  .zero 64
result:
  .zero 8
