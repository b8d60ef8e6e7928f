/*
 * Runs on the core testbench only: the ordering device does not exist in
 * Spike.
 *
 * An I/O load must see every older store to the device, in program order,
 * and the device logs the order of all accesses for the testbench.
 */
#include "dgf_test.h"

  .text
  .globl main
main:
  li s0, DGF_ORDER_BASE
  la s1, shadow

  /* store then load the same register, every size */
  CHECK 1
  li t0, 0x1111222233334444
  sd t0, 0(s0)
  ld t1, 0(s0)
  bne t0, t1, dgf_fail
  CHECK 2
  li t0, 0x55667788
  sw t0, 8(s0)
  lw t1, 8(s0)
  bne t0, t1, dgf_fail
  CHECK 3
  li t0, 0x99aa
  sh t0, 16(s0)
  lhu t1, 16(s0)
  bne t0, t1, dgf_fail
  CHECK 4
  li t0, 0xbb
  sb t0, 24(s0)
  lbu t1, 24(s0)
  bne t0, t1, dgf_fail

  /* back-to-back stores to several registers, then the loads */
  CHECK 5
  li t0, 1
  sd t0, 32(s0)
  li t0, 2
  sd t0, 40(s0)
  li t0, 3
  sd t0, 32(s0)
  li t0, 4
  sd t0, 48(s0)
  ld t1, 48(s0)
  ld t2, 32(s0)
  ld t3, 40(s0)
  EXPECT t1, 4
  EXPECT t2, 3
  EXPECT t3, 2

  /* device and cached accesses mixed */
  CHECK 6
  li s2, 0
1:
  addi t0, s2, 100
  sd t0, 0(s1)
  sd t0, 56(s0)
  addi t0, t0, 1
  sd t0, 8(s1)
  ld t1, 56(s0)
  ld t2, 0(s1)
  sd t1, 64(s0)
  ld t3, 64(s0)
  bne t1, t2, dgf_fail
  bne t1, t3, dgf_fail
  ld t2, 8(s1)
  addi t2, t2, -1
  bne t1, t2, dgf_fail
  addi s2, s2, 1
  li t0, 32
  bltu s2, t0, 1b

  /* a load before a store to the same register sees the old value */
  CHECK 7
  li t0, 0xabc
  sd t0, 72(s0)
  ld t1, 72(s0)
  li t0, 0xdef
  sd t0, 72(s0)
  ld t2, 72(s0)
  EXPECT t1, 0xabc
  EXPECT t2, 0xdef

  /* mtime never goes backwards */
  CHECK 8
  li t0, DGF_MTIME
  ld t1, 0(t0)
  ld t2, 0(t0)
  bltu t2, t1, dgf_fail
  PASS

  .data
  .align 6
shadow:
  .zero 16
