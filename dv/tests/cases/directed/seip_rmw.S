/*
 * Runs on the core testbench only: Spike has no interrupt control register
 * on the device page.
 *
 * CSRRS and CSRRC on mip modify the software-writable SEIP bit alone, while
 * rd reads that bit ORed with the seip input. SEIP stays disabled in mie, so
 * nothing traps. Each case starts from csrw mip, zero, which writes SEIP
 * exactly, so a failing case leaves nothing behind.
 */
#include "dgf_test.h"

#define SSIP (1 << IRQ_S_SOFT)
#define SEIP (1 << IRQ_S_EXT)
#define BOTH (SSIP | SEIP)

.macro WAIT_MIP mask, value
  li t3, 10000
3:
  csrr t4, mip
  andi t4, t4, \mask
  li t6, \value
  beq t4, t6, 4f
  addi t3, t3, -1
  bnez t3, 3b
  FAIL
4:
.endm

/* fail unless reg holds value in the bits of mask; clobbers t5, t6 */
.macro EXPECT_BITS reg, mask, value
  andi t5, \reg, \mask
  li t6, \value
  bne t5, t6, dgf_fail
.endm

.macro PIN_HIGH
  li t0, DGF_INT_SEIP
  sd t0, 0(s0)
  WAIT_MIP SEIP, SEIP
.endm

/* The fromhost read returns only after the write has reached the device,
   and the loop then covers the synchronizer many times over. mip is not
   polled, because a wrongly latched SEIP would never drop. */
.macro PIN_LOW
  sd zero, 0(s0)
  ld t0, 0(s1)
  li t1, 100
5:
  addi t1, t1, -1
  bnez t1, 5b
.endm

.macro EXPECT_MIP mask, value
  csrr t0, mip
  EXPECT_BITS t0, \mask, \value
.endm

  .text
  .globl main
main:
  li s0, DGF_INT_CTRL
  li s1, DGF_FROMHOST
  csrw mie, zero
  sd zero, 0(s0)
  CHECK 1
  PIN_LOW
  EXPECT_MIP BOTH, 0
  PIN_HIGH

  /* csrrs of SSIP while the pin is high */
  CHECK 2
  li t1, SSIP
  csrrs t2, mip, t1
  EXPECT_BITS t2, BOTH, SEIP
  CHECK 3
  PIN_LOW
  EXPECT_MIP BOTH, SSIP

  /* the same without rd */
  CHECK 4
  csrw mip, zero
  PIN_HIGH
  csrrsi x0, mip, SSIP
  PIN_LOW
  EXPECT_MIP BOTH, SSIP

  /* csrrc of SSIP while the pin is high */
  CHECK 5
  csrw mip, zero
  csrsi mip, SSIP
  PIN_HIGH
  li t1, SSIP
  csrrc t2, mip, t1
  EXPECT_BITS t2, BOTH, BOTH
  CHECK 6
  PIN_LOW
  EXPECT_MIP BOTH, 0

  CHECK 7
  csrw mip, zero
  csrsi mip, SSIP
  PIN_HIGH
  csrrci x0, mip, SSIP
  PIN_LOW
  EXPECT_MIP BOTH, 0

  /* csrrs of SEIP itself is kept after the pin drops */
  CHECK 8
  csrw mip, zero
  PIN_HIGH
  li t1, SEIP
  csrrs t2, mip, t1
  EXPECT_BITS t2, BOTH, SEIP
  CHECK 9
  PIN_LOW
  EXPECT_MIP BOTH, SEIP
  CHECK 10
  li t1, SEIP
  csrc mip, t1
  EXPECT_MIP BOTH, 0

  /* csrrc of SEIP clears the written bit, the pin still reads */
  CHECK 11
  csrw mip, zero
  li t1, SEIP
  csrs mip, t1
  PIN_HIGH
  csrrc t2, mip, t1
  EXPECT_BITS t2, BOTH, SEIP
  EXPECT_MIP BOTH, SEIP
  CHECK 12
  PIN_LOW
  EXPECT_MIP BOTH, 0

  /* csrrw writes the bit as given */
  CHECK 13
  csrw mip, zero
  PIN_HIGH
  li t1, SSIP
  csrrw t2, mip, t1
  EXPECT_BITS t2, BOTH, SEIP
  CHECK 14
  PIN_LOW
  EXPECT_MIP BOTH, SSIP
  csrw mip, zero
  EXPECT_MIP BOTH, 0

  PASS
