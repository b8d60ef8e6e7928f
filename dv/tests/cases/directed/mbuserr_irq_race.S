// tb-args: +axi_error_permille=1000 +axi_error_lo=240 +axi_error_hi=248 +axi_error_reads=0 +axi_error_b_delays=1:12
/*
 * Runs on the core testbench only, because Spike has neither bus errors nor
 * mbuserr.
 *
 * The sweep of mbuserr_write_race with the bus-error interrupt enabled. An
 * error kept by the csrrw leaves VALID set after the write, so the
 * interrupt must follow. The handler swaps the record out and returns, so
 * each round must find the record exactly once, in the csrrw or in the
 * handler, and nothing left by the final swap.
 */
#include "dgf_test.h"

#define CSR_MBUSERR      0x7c0
#define ERROR_ADDRESS    0x240
#define CHAIN_MAX        59
#define WAIT_LOOPS       150
#define MIE_BUS_ERROR    (1 << 16)
#define CAUSE_BUS_ERROR  0x8000000000000010

#define RECORD           0xa000000000000240

.macro ROUND links
  li s5, 2
1:
  li s6, 0
  li s7, 0
  li s8, 0
  csrsi mstatus, MSTATUS_MIE
  sd s2, ERROR_ADDRESS(zero)
  .rept \links
  addi a5, a5, 1
  .endr
  csrrw a0, CSR_MBUSERR, zero

  li t0, WAIT_LOOPS
2:
  addi t0, t0, -1
  bnez t0, 2b
  csrci mstatus, MSTATUS_MIE
  csrrw a1, CSR_MBUSERR, zero

  jal check_round
  addi s3, s3, 1
  addi s5, s5, -1
  bnez s5, 1b
.endm

  .text
  .globl main
main:
  CHECK 1
  csrw mie, zero
  csrw CSR_MBUSERR, zero
  csrr t0, CSR_MBUSERR
  bnez t0, dgf_fail

  li s2, 0x0123456789abcdef
  li s3, 0
  li a5, 0

  /* a recorded error shows in mip and leaves it with the swap */
  CHECK 2
  li t0, MIE_BUS_ERROR
  csrs mie, t0
  sd s2, ERROR_ADDRESS(zero)
  li t0, WAIT_LOOPS
1:
  addi t0, t0, -1
  bnez t0, 1b
  csrr a0, mip
  csrrw a1, CSR_MBUSERR, zero
  csrr a2, mip
  li t1, MIE_BUS_ERROR
  and a0, a0, t1
  bne a0, t1, dgf_fail
  CHECK 3
  li t1, RECORD
  bne a1, t1, dgf_fail
  CHECK 4
  li t1, MIE_BUS_ERROR
  and a2, a2, t1
  bnez a2, dgf_fail

  la t0, bus_error_handler
  csrw mtvec, t0

  .set links, 0
  .rept CHAIN_MAX + 1
  ROUND links
  .set links, links + 1
  .endr

  CHECK 5
  li t0, 2 * (CHAIN_MAX + 1)
  bne s3, t0, dgf_fail
  PASS

/*
 * 10 left pending with the interrupt enabled, 11 more than one interrupt,
 * 12 wrong cause, 13 record in both or wrong, 14 record lost.
 */
check_round:
  CHECK 10
  bnez a1, dgf_fail
  CHECK 11
  li t1, 1
  bgtu s8, t1, dgf_fail
  li t1, RECORD
  beqz s8, 1f
  CHECK 12
  li t2, CAUSE_BUS_ERROR
  bne s6, t2, dgf_fail
  CHECK 13
  bne s7, t1, dgf_fail
  bnez a0, dgf_fail
  ret
1:
  CHECK 14
  bne a0, t1, dgf_fail
  ret

/* s6 to s8 belong to this handler */
  .align 2
bus_error_handler:
  csrr s6, mcause
  csrrw s7, CSR_MBUSERR, zero
  addi s8, s8, 1
  mret
