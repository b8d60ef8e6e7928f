// tb-args: +axi_error_permille=1000 +axi_error_lo=88000000 +axi_error_hi=88001000 +axi_error_writes=0
/*
 * Runs on the core testbench only: every read of the error page gets an
 * error response from the memory model, and Spike has neither bus errors
 * nor mbuserr.
 *
 * A committed store that misses and whose line fill fails cannot trap. It
 * must be dropped, recorded in mbuserr as kind 3 and raise the bus-error
 * interrupt, and a fence behind it must still complete. Nothing else may
 * touch the error page, so that no other fill there can fail first.
 */
#include "dgf_test.h"

#define ERROR_PAGE       0x88000000
#define LINE_A           (ERROR_PAGE + 0x028)
#define LINE_B           (ERROR_PAGE + 0x100)
#define LINE_C           (ERROR_PAGE + 0x208)
#define LINE_D           (ERROR_PAGE + 0x330)

#define CSR_MBUSERR      0x7c0
#define BUSERR_VALID     (1 << 63)
#define BUSERR_OVERFLOW  (1 << 59)
#define BUSERR_KIND      60
#define KIND_STORE_FILL  3
#define ADDRESS_BITS     40
#define IRQ_BUS_ERROR    16
#define MIP_BUS_ERROR    (1 << IRQ_BUS_ERROR)
#define POLL_LIMIT       5000

/* wait until mbuserr has all bits of mask set, leaving it in a0 */
.macro POLL_MBUSERR mask
  li t3, POLL_LIMIT
3:
  csrr a0, CSR_MBUSERR
  li t4, \mask
  and t4, a0, t4
  li t6, \mask
  beq t4, t6, 4f
  addi t3, t3, -1
  bnez t3, 3b
  FAIL
4:
.endm

/* fail unless a0 records a store fill error on the line of address */
.macro EXPECT_STORE_FILL address
  srli t0, a0, BUSERR_KIND
  andi t0, t0, 7
  EXPECT t0, KIND_STORE_FILL
  slli t0, a0, (64 - ADDRESS_BITS)
  srli t0, t0, (64 - ADDRESS_BITS + 6)
  EXPECT t0, ((\address) >> 6)
.endm

.macro EXPECT_CLEAR
  csrr t0, CSR_MBUSERR
  bnez t0, dgf_fail
  csrr t0, mip
  li t1, MIP_BUS_ERROR
  and t0, t0, t1
  bnez t0, dgf_fail
.endm

  .text
  .globl main
main:
  la s0, scratch
  CHECK 1
  csrw CSR_MBUSERR, zero
  EXPECT_CLEAR

  /* a store whose fill fails, then a fence that must complete */
  CHECK 2
  li s1, LINE_A
  li t0, 0x1111222233334444
  sd t0, 0(s1)
  fence
  li t0, 0x5555
  sd t0, 0(s0)
  ld t1, 0(s0)
  bne t0, t1, dgf_fail
  POLL_MBUSERR BUSERR_VALID

  CHECK 3
  EXPECT_STORE_FILL LINE_A
  li t0, BUSERR_OVERFLOW
  and t0, a0, t0
  bnez t0, dgf_fail

  /* pending while valid, gone once software clears it */
  CHECK 4
  csrr t0, mip
  li t1, MIP_BUS_ERROR
  and t0, t0, t1
  beqz t0, dgf_fail
  CHECK 5
  csrw CSR_MBUSERR, zero
  EXPECT_CLEAR

  /* the store installed nothing, so a load of its line fails precisely */
  CHECK 6
  EXPECT_TRAP 1f
2:
  ld a1, 0(s1)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  bne t0, s1, dgf_fail
  CHECK 7
  EXPECT_CLEAR

  /* a second error while valid sets overflow and keeps the first */
  CHECK 8
  li s2, LINE_B
  li s3, LINE_C
  sw s2, 0(s2)
  sh s3, 0(s3)
  fence
  POLL_MBUSERR (BUSERR_VALID | BUSERR_OVERFLOW)
  CHECK 9
  srli t0, a0, BUSERR_KIND
  andi t0, t0, 7
  EXPECT t0, KIND_STORE_FILL
  slli t0, a0, (64 - ADDRESS_BITS)
  srli t0, t0, (64 - ADDRESS_BITS + 6)
  li t1, (LINE_B >> 6)
  beq t0, t1, 5f
  li t1, (LINE_C >> 6)
  bne t0, t1, dgf_fail
5:
  csrw CSR_MBUSERR, zero
  CHECK 10
  EXPECT_CLEAR

  /* the local interrupt, taken when enabled */
  CHECK 11
  li t0, MIP_BUS_ERROR
  csrw mie, t0
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
  li s4, LINE_D
  sb s4, 0(s4)
  fence
  li t3, POLL_LIMIT
6:
  addi t3, t3, -1
  bnez t3, 6b
  FAIL
1:
  CHECK 12
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  li t1, BUSERR_VALID | IRQ_BUS_ERROR
  bne t0, t1, dgf_fail
  csrr a0, CSR_MBUSERR
  bgez a0, dgf_fail
  EXPECT_STORE_FILL LINE_D
  csrw CSR_MBUSERR, zero
  CHECK 13
  EXPECT_CLEAR

  /* enabled again with nothing pending, and no interrupt comes */
  CHECK 14
  csrsi mstatus, MSTATUS_MIE
  li t3, 200
7:
  addi t3, t3, -1
  bnez t3, 7b
  csrci mstatus, MSTATUS_MIE
  csrw mie, zero

  /* the line of the first error is still absent */
  CHECK 15
  li t0, 0x77
  sb t0, 1(s1)
  fence
  POLL_MBUSERR BUSERR_VALID
  CHECK 16
  EXPECT_STORE_FILL LINE_A
  csrw CSR_MBUSERR, zero
  EXPECT_CLEAR
  PASS

  .bss
  .balign 64
scratch:
  .zero 64
