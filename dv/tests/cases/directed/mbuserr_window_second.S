// tb-args: +axi_error_permille=1000 +axi_error_lo=240 +axi_error_hi=250 +axi_error_reads=0 +axi_error_b_delays=1:1:1:12
/*
 * Runs on the core testbench only, because Spike has neither bus errors nor
 * mbuserr.
 *
 * With a record already held, a second uncached store error sweeps across a
 * csrrw that swaps mbuserr with zero. Each round stores to 0x240, which the
 * memory model fails, and waits until that error is recorded. It then stores
 * to 0x248, which also fails, runs a chain of dependent adds and swaps
 * mbuserr to zero twice, the second time long after the second error has
 * arrived. The swap is atomic, so only two outcomes are allowed:
 *
 *   before   the second error came before the swap's read, which returns
 *            the first record with OVERFLOW, and the second swap reads 0
 *   after    the swap reads the first record alone, and the second error
 *            is recorded afresh (VALID, kind 2, 0x248), also when it came
 *            between the swap's read and its write
 *
 * The chain grows by one every two rounds, and the memory model answers the
 * second write 1 cycle after its data beat in even rounds and 12 cycles
 * after it in odd rounds, so the arrival sweeps across the first swap. A
 * failing round is printed with both values read. The number of rounds of
 * each outcome is printed at the end, and the program fails unless both
 * occur, because a sweep that never crosses the swap checks nothing.
 */
#include "dgf_test.h"

#define CSR_MBUSERR      0x7c0
#define FIRST_ADDRESS    0x240
#define SECOND_ADDRESS   0x248
#define CHAIN_MAX        59
#define RECORD_LOOPS     60
#define WAIT_LOOPS       150
#define ROUNDS           (2 * (CHAIN_MAX + 1))

#define FIRST_RECORD     0xa000000000000240
#define SECOND_RECORD    0xa000000000000248
#define OVERFLOW         0x0800000000000000

.macro ROUND links
  li s5, 2
1:
  sd s2, FIRST_ADDRESS(zero)
  li t0, RECORD_LOOPS
2:
  addi t0, t0, -1
  bnez t0, 2b

  sd s2, SECOND_ADDRESS(zero)
  .rept \links
  addi a5, a5, 1
  .endr
  csrrw a0, CSR_MBUSERR, zero

  li t0, WAIT_LOOPS
3:
  addi t0, t0, -1
  bnez t0, 3b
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
  li s6, 0
  li s7, 0
  li a5, 0

  .set links, 0
  .rept CHAIN_MAX + 1
  ROUND links
  .set links, links + 1
  .endr

  CHECK 5
  li t0, ROUNDS
  bne s3, t0, dgf_fail

  la a2, text_before
  jal put_text
  mv a2, s6
  jal put_decimal
  la a2, text_after
  jal put_text
  mv a2, s7
  jal put_decimal
  la a2, text_rounds
  jal put_text
  li a2, '\n'
  jal put_char

  CHECK 6
  beqz s6, dgf_fail
  CHECK 7
  beqz s7, dgf_fail
  PASS

/* 2 first record lost or altered, 3 a record left after the overflow was read, 4 second record lost or altered */
check_round:
  li t1, FIRST_RECORD | OVERFLOW
  bne a0, t1, 1f
  CHECK 3
  bnez a1, report_round
  addi s6, s6, 1
  ret
1:
  CHECK 2
  li t1, FIRST_RECORD
  bne a0, t1, report_round
  CHECK 4
  li t1, SECOND_RECORD
  bne a1, t1, report_round
  addi s7, s7, 1
  ret

report_round:
  mv s8, a0
  mv s9, a1
  la a2, text_round
  jal put_text
  mv a2, s3
  jal put_decimal
  la a2, text_first
  jal put_text
  mv a2, s8
  jal put_hex
  la a2, text_second
  jal put_text
  mv a2, s9
  jal put_hex
  li a2, '\n'
  jal put_char
  j dgf_fail

/* console output of a2; these clobber t0 to t3 and a2 */
put_char:
  li t0, DGF_CONSOLE
  sd a2, 0(t0)
  ret

put_text:
  li t0, DGF_CONSOLE
1:
  lbu t1, 0(a2)
  beqz t1, 2f
  sd t1, 0(t0)
  addi a2, a2, 1
  j 1b
2:
  ret

put_hex:
  li t0, DGF_CONSOLE
  li t2, 60
  li t3, 10
1:
  srl t1, a2, t2
  andi t1, t1, 0xf
  bltu t1, t3, 2f
  addi t1, t1, 'a' - '0' - 10
2:
  addi t1, t1, '0'
  sd t1, 0(t0)
  addi t2, t2, -4
  bgez t2, 1b
  ret

put_decimal:
  addi sp, sp, -32
  addi t2, sp, 32
  li t3, 10
1:
  remu t1, a2, t3
  divu a2, a2, t3
  addi t1, t1, '0'
  addi t2, t2, -1
  sb t1, 0(t2)
  bnez a2, 1b
  li t0, DGF_CONSOLE
  addi t3, sp, 32
2:
  lbu t1, 0(t2)
  sd t1, 0(t0)
  addi t2, t2, 1
  bltu t2, t3, 2b
  addi sp, sp, 32
  ret

  .section .rodata
text_round:
  .asciz "mbuserr_window_second: round "
text_first:
  .asciz " first swap read "
text_second:
  .asciz " second swap read "
text_before:
  .asciz "mbuserr_window_second: second error before the swap in "
text_after:
  .asciz " rounds, after its read in "
text_rounds:
  .asciz " rounds"
