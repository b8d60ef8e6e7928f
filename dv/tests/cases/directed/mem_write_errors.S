// tb-args: +axi_error_permille=1000 +axi_error_lo=88000000 +axi_error_hi=88001000 +axi_error_reads=0 +stall_b=50
/*
 * Runs on the core testbench only: every write to the error page gets an
 * error response from the memory model, and Spike has neither bus errors
 * nor mbuserr. The memory model also holds back write responses at random.
 *
 * A line write-back that fails and an uncached store that fails cannot be
 * tied to an instruction. Each must be recorded in mbuserr (kind 1 with the
 * line address, kind 2 with the access address) and make the bus-error
 * interrupt pending, and the first is also taken as an interrupt. Line A is
 * forced out of the D-cache and the L2 by loads of lines at a 64 KiB stride,
 * which share its set in both. The uncached store goes to an I/O address
 * that no device decodes.
 */
#include "dgf_test.h"

#define ERROR_PAGE       0x88000000
#define LINE_A           (ERROR_PAGE + 0x0c0)
#define LINE_B           (ERROR_PAGE + 0x740)
#define NO_DEVICE        0x20000010
#define L2_STRIDE        0x10000
#define EVICT_LINES      32

#define CSR_MBUSERR      0x7c0
#define BUSERR_VALID     (1 << 63)
#define BUSERR_KIND      60
#define KIND_WRITEBACK   1
#define KIND_UNCACHED    2
#define ADDRESS_BITS     40
#define IRQ_BUS_ERROR    16
#define MIP_BUS_ERROR    (1 << IRQ_BUS_ERROR)
#define POLL_LIMIT       20000

.macro POLL_MBUSERR
  li t3, POLL_LIMIT
3:
  csrr a0, CSR_MBUSERR
  bltz a0, 4f
  addi t3, t3, -1
  bnez t3, 3b
  FAIL
4:
.endm

/* fail unless a0 holds kind and exactly this address */
.macro EXPECT_RECORD kind, address
  srli t0, a0, BUSERR_KIND
  andi t0, t0, 7
  EXPECT t0, \kind
  slli t0, a0, (64 - ADDRESS_BITS)
  srli t0, t0, (64 - ADDRESS_BITS)
  EXPECT t0, \address
.endm

.macro EXPECT_PENDING
  csrr t0, mip
  li t1, MIP_BUS_ERROR
  and t0, t0, t1
  beqz t0, dgf_fail
.endm

.macro EXPECT_CLEAR
  csrr t0, CSR_MBUSERR
  bnez t0, dgf_fail
  csrr t0, mip
  li t1, MIP_BUS_ERROR
  and t0, t0, t1
  bnez t0, dgf_fail
.endm

/* store to the line at reg, then load lines of its set until it has left both caches */
.macro EVICT reg
  li t0, 0x0123456789abcdef
  sd t0, 0(\reg)
  fence
  li t2, L2_STRIDE
  mv a3, \reg
  li t1, 0
  .rept EVICT_LINES
  add a3, a3, t2
  add a3, a3, t1
  sub a3, a3, t1
  ld t1, 0(a3)
  .endr
.endm

  .text
  .globl main
main:
  CHECK 1
  csrw CSR_MBUSERR, zero
  EXPECT_CLEAR

  /* a write-back that fails */
  CHECK 2
  li s1, LINE_A
  EVICT s1
  POLL_MBUSERR
  CHECK 3
  EXPECT_RECORD KIND_WRITEBACK, LINE_A
  EXPECT_PENDING
  csrw CSR_MBUSERR, zero
  CHECK 4
  EXPECT_CLEAR

  /* an uncached store that fails, and a fence behind it that completes */
  CHECK 5
  li s2, NO_DEVICE
  li t0, 0x55aa
  sw t0, 0(s2)
  fence
  POLL_MBUSERR
  CHECK 6
  EXPECT_RECORD KIND_UNCACHED, NO_DEVICE
  EXPECT_PENDING
  csrw CSR_MBUSERR, zero
  CHECK 7
  EXPECT_CLEAR

  /* a failed write-back taken as the local interrupt */
  CHECK 8
  li t0, MIP_BUS_ERROR
  csrw mie, t0
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
  li s3, LINE_B
  EVICT s3
  li t3, POLL_LIMIT
6:
  addi t3, t3, -1
  bnez t3, 6b
  FAIL
1:
  CHECK 9
  csrw mie, zero
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  li t1, BUSERR_VALID | IRQ_BUS_ERROR
  bne t0, t1, dgf_fail
  csrr a0, CSR_MBUSERR
  bgez a0, dgf_fail
  EXPECT_RECORD KIND_WRITEBACK, LINE_B
  csrw CSR_MBUSERR, zero
  CHECK 10
  EXPECT_CLEAR
  PASS
