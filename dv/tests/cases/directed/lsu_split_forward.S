/*
 * Runs on the core testbench only: Spike traps every misaligned access,
 * while the core splits it.
 *
 * Forwarding between split accesses across a doubleword, a line and a
 * page, behind two divides that hold the head, so the stores are still in
 * the store queue when the loads search it:
 *   1. a split store, then aligned loads of each of its doublewords,
 *   2. two aligned stores, then a split load that takes bytes from both,
 *   3. a split store, then split loads that overlap it partly,
 *   4. a split store whose data comes from the divides, then a split load
 *      of its bytes, which waits for the data.
 * The reference model checks every loaded value.
 */
#include "dgf_test.h"
#include "lsu_order.h"

.macro FORWARD base, boundary
  LATE t3, zero
  addi s2, s2, 0x135
  sd s2, \boundary - 3(\base)
  ld a1, \boundary - 8(\base)
  ld a2, \boundary(\base)
  lbu a3, \boundary - 1(\base)
  add s3, s3, a1
  add s3, s3, a2
  add s3, s3, a3

  LATE t3, zero
  addi s2, s2, 0x135
  sd s2, \boundary - 8(\base)
  not t0, s2
  sd t0, \boundary(\base)
  ld a1, \boundary - 3(\base)
  lw a2, \boundary - 2(\base)
  lh a3, \boundary - 1(\base)
  add s3, s3, a1
  add s3, s3, a2
  add s3, s3, a3

  LATE t3, zero
  addi s2, s2, 0x135
  sd s2, \boundary - 5(\base)
  lw a1, \boundary - 2(\base)
  ld a2, \boundary - 7(\base)
  lhu a3, \boundary - 1(\base)
  ld a4, \boundary - 1(\base)
  add s3, s3, a1
  add s3, s3, a2
  add s3, s3, a3
  add s3, s3, a4

  LATE t3, s2
  sw t3, \boundary - 2(\base)
  ld a1, \boundary - 4(\base)
  lhu a2, \boundary - 1(\base)
  add s3, s3, a1
  add s3, s3, a2
.endm

  .text
  .globl main
main:
  la s0, area
  li t0, 4096
  add s1, s0, t0
  li s2, 0x0807060504030201
  li s3, 0

  /* every round twice: the first with cold lines, the second warm */
  .rept 2
  CHECK 1
  FORWARD s0, 0x18
  CHECK 2
  FORWARD s0, 0x40
  CHECK 3
  FORWARD s1, 0
  .endr

  /* the bytes left in memory */
  CHECK 4
  .irp offset, -16, -8, 0, 8
    ld a1, 0x18 + \offset(s0)
    ld a2, 0x40 + \offset(s0)
    ld a3, \offset(s1)
    add s3, s3, a1
    add s3, s3, a2
    add s3, s3, a3
  .endr
  PASS

  .data
  .balign 4096
area:
  .rept 8192
  .byte ((. - area) * 29 + 7) & 0xff
  .endr
