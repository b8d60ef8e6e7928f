// tb-args: +axi_error_permille=1000 +axi_error_lo=240 +axi_error_hi=248 +axi_error_reads=0 +axi_error_b_delays=1:12
/*
 * Runs on the core testbench only, because Spike has neither bus errors nor
 * mbuserr.
 *
 * The set, clear and immediate forms of a CSR instruction read and write
 * mbuserr in one atomic step, as csrrw does. Each round stores to 0x240,
 * which the memory model fails, runs a chain of dependent adds, accesses
 * mbuserr with the form under test, then swaps it to zero long after the
 * error has arrived. The chain grows by one every two rounds, and the
 * failed write is answered 1 cycle after its data beat in even rounds and
 * 12 cycles after it in odd rounds, so the arrival sweeps across the first
 * access. A form that writes leaves the fields of what it read, with VALID
 * clear, when the record was there at the read, and the record when it
 * came later. A form that does not write leaves the record in place.
 */
#include "dgf_test.h"

#define CSR_MBUSERR      0x7c0
#define ERROR_ADDRESS    0x240
#define CHAIN_MAX        59
#define WAIT_LOOPS       150

/* VALID, kind 2 (uncached store) and the store's address, OVERFLOW clear */
#define RECORD           0xa000000000000240
#define RECORD_FIELDS    0x2000000000000240
#define IMMEDIATE        5

.macro ROUND links, check, access:vararg
  li s5, 2
1:
  sd s2, ERROR_ADDRESS(zero)
  .rept \links
  addi a5, a5, 1
  .endr
  \access

  li t0, WAIT_LOOPS
2:
  addi t0, t0, -1
  bnez t0, 2b
  csrrw a1, CSR_MBUSERR, zero

  jal \check
  addi s3, s3, 1
  addi s5, s5, -1
  bnez s5, 1b
.endm

.macro SWEEP check, access:vararg
  .set links, 0
  .rept CHAIN_MAX + 1
  ROUND links, \check, \access
  .set links, links + 1
  .endr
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

  /* a record already there is read once and cleared by the swap */
  CHECK 2
  sd s2, ERROR_ADDRESS(zero)
  li t0, WAIT_LOOPS
1:
  addi t0, t0, -1
  bnez t0, 1b
  csrrw a0, CSR_MBUSERR, zero
  csrrw a1, CSR_MBUSERR, zero
  csrr a2, CSR_MBUSERR
  li t1, RECORD
  bne a0, t1, dgf_fail
  CHECK 3
  bnez a1, dgf_fail
  bnez a2, dgf_fail

  /* csrrs with a mask of bits that read 0 */
  li s4, 1 << 45
  SWEEP check_written, csrrs a0, CSR_MBUSERR, s4

  /* csrrc of every bit, and of VALID alone */
  li s4, -1
  SWEEP check_cleared, csrrc a0, CSR_MBUSERR, s4
  li s4, 1 << 63
  SWEEP check_written, csrrc a0, CSR_MBUSERR, s4

  /* csrrci leaves the record's fields, whose low five bits are zero */
  SWEEP check_written, csrrci a0, CSR_MBUSERR, 31

  /* forms that do not write */
  SWEEP check_unwritten, csrrs a0, CSR_MBUSERR, zero
  SWEEP check_unwritten, csrrc a0, CSR_MBUSERR, zero
  SWEEP check_unwritten, csrrsi a0, CSR_MBUSERR, 0

  SWEEP check_immediate, csrrwi a0, CSR_MBUSERR, IMMEDIATE

  CHECK 4
  li t0, 8 * 2 * (CHAIN_MAX + 1)
  bne s3, t0, dgf_fail
  PASS

/*
 * A writing form that read the record left its fields with VALID clear
 * (check 10 for the read, 11 for what is left), and one that did not read
 * it must have kept it (12 for stray bits in the empty read, 13 for a lost
 * or wrong record).
 */
check_written:
  li t1, RECORD
  bgez a0, 1f
  CHECK 10
  bne a0, t1, dgf_fail
  CHECK 11
  li t1, RECORD_FIELDS
  bne a1, t1, dgf_fail
  ret
1:
  CHECK 12
  bnez a0, dgf_fail
  CHECK 13
  bne a1, t1, dgf_fail
  ret

/* csrrc of every bit writes zero, so exactly one read holds the record (14 to 16) */
check_cleared:
  li t1, RECORD
  bgez a0, 1f
  CHECK 14
  bne a0, t1, dgf_fail
  CHECK 15
  bnez a1, dgf_fail
  ret
1:
  CHECK 15
  bnez a0, dgf_fail
  CHECK 16
  bne a1, t1, dgf_fail
  ret

/* the record stays, read or not (20 wrong first read, 21 record gone) */
check_unwritten:
  li t1, RECORD
  CHECK 21
  bne a1, t1, dgf_fail
  CHECK 20
  beqz a0, 1f
  bne a0, t1, dgf_fail
1:
  ret

/* csrrwi stores the immediate as ADDR, so the later swap reads it back (30 to 33) */
check_immediate:
  li t1, RECORD
  bgez a0, 1f
  CHECK 30
  bne a0, t1, dgf_fail
  CHECK 31
  li t1, IMMEDIATE
  bne a1, t1, dgf_fail
  ret
1:
  CHECK 32
  bnez a0, dgf_fail
  CHECK 33
  bne a1, t1, dgf_fail
  ret
