/*
 * Runs on the core testbench only: Spike traps every misaligned access,
 * while the core splits it.
 *
 * Every size and every offset that crosses a doubleword, a line and a
 * page, for integer and FP stores and loads. Each store and its load-back
 * sit behind two divides that they do not use, so they issue long before
 * they reach the head. The reference model checks every loaded value.
 */
#include "dgf_test.h"
#include "lsu_order.h"

/* store then load back at base + offset, behind a busy head */
.macro ROUND store, load, base, offset
  LATE t3, zero
  addi s2, s2, 0x123
  \store s2, \offset(\base)
  \load a1, \offset(\base)
  add s3, s3, a1
.endm

.macro ROUND_FP store, load, base, offset
  LATE t3, zero
  addi s2, s2, 0x123
  fmv.d.x fs2, s2
  \store fs2, \offset(\base)
  \load fa1, \offset(\base)
  fmv.x.d a1, fa1
  add s3, s3, a1
.endm

/* loads of each size across the boundary, on bytes that no store touched */
.macro LOADS base, boundary
  .irp k, 1, 2, 3, 4, 5, 6, 7
    LATE t3, zero
    ld a1, \boundary - \k(\base)
    add s3, s3, a1
  .endr
  .irp k, 1, 2, 3
    lw a2, \boundary - \k(\base)
    lwu a3, \boundary - \k(\base)
    add s3, s3, a2
    add s3, s3, a3
  .endr
  lh a4, \boundary - 1(\base)
  lhu a5, \boundary - 1(\base)
  add s3, s3, a4
  add s3, s3, a5
.endm

.macro SWEEP base, boundary
  .irp k, 1, 2, 3, 4, 5, 6, 7
    ROUND sd, ld, \base, \boundary - \k
    ROUND_FP fsd, fld, \base, \boundary - \k
  .endr
  .irp k, 1, 2, 3
    ROUND sw, lw, \base, \boundary - \k
    ROUND sw, lwu, \base, \boundary - \k
    ROUND_FP fsw, flw, \base, \boundary - \k
  .endr
  ROUND sh, lh, \base, \boundary - 1
  ROUND sh, lhu, \base, \boundary - 1
.endm

  .text
  .globl main
main:
  la s0, area
  li t0, 4096
  add s1, s0, t0
  li s2, 0x0102030405060708
  li s3, 0

  /* untouched bytes first, read cold */
  CHECK 1
  li t0, 8192
  add s4, s0, t0
  LOADS s0, 0x218
  LOADS s0, 0x240
  LOADS s4, 0

  CHECK 2
  SWEEP s0, 0x18

  CHECK 3
  SWEEP s0, 0x40

  CHECK 4
  SWEEP s1, 0

  /* bytes written by the sweeps, read back cold from the cache */
  CHECK 5
  .irp k, 1, 2, 3, 4, 5, 6, 7
    ld a1, 0x18 - \k(s0)
    ld a2, 0x40 - \k(s0)
    ld a3, -\k(s1)
    add s3, s3, a1
    add s3, s3, a2
    add s3, s3, a3
  .endr
  PASS

  .data
  .balign 4096
area:
  .rept 12288
  .byte ((. - area) * 37 + 11) & 0xff
  .endr
