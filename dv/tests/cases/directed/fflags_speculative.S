#include "dgf_test.h"

#define FLAG_NX 0x01
#define FLAG_UF 0x02
#define FLAG_OF 0x04
#define FLAG_DZ 0x08
#define FLAG_NV 0x10

/*
 * Each round advances a xorshift state and, on one of its bits, skips an FP
 * operation that raises one flag. The branch cannot be learned, so the
 * operation often runs on a wrong path, where it must leave fflags alone.
 * The flags expected are kept in s3 without FP. Rounds use each rounding
 * mode in turn through frm and check the result of a rounding-sensitive
 * divide against the one computed with the static mode.
 */

.macro ROUND_STEP bit, flag, operation
  andi t0, s0, \bit
  beqz t0, 1f
  \operation
  ori s3, s3, \flag
1:
.endm

  .text
  .globl main
main:
  li s0, 0x9e3779b97f4a7c15
  li s1, 400
  li s3, 0
  csrw fflags, zero

  /* operands: 1, 0, -1, huge, tiny, 3 */
  li t0, 0x3ff0000000000000
  fmv.d.x fs0, t0
  fmv.d.x fs1, zero
  li t0, 0xbff0000000000000
  fmv.d.x fs2, t0
  li t0, 0x7fefffffffffffff
  fmv.d.x fs3, t0
  li t0, 0x0010000000000000
  fmv.d.x fs4, t0
  li t0, 0x4008000000000000
  fmv.d.x fs5, t0

round:
  slli t0, s0, 13
  xor s0, s0, t0
  srli t0, s0, 7
  xor s0, s0, t0
  slli t0, s0, 17
  xor s0, s0, t0

  /* one flag each, then a check that nothing else was raised */
  CHECK 1
  ROUND_STEP 0x01, FLAG_DZ, "fdiv.d ft0, fs0, fs1"
  ROUND_STEP 0x02, FLAG_NV, "fsqrt.d ft1, fs2"
  ROUND_STEP 0x04, FLAG_OF | FLAG_NX, "fmul.d ft2, fs3, fs3"
  ROUND_STEP 0x08, FLAG_UF | FLAG_NX, "fmul.d ft3, fs4, fs4"
  ROUND_STEP 0x10, FLAG_NX, "fdiv.d ft4, fs0, fs5"
  frflags t1
  bne t1, s3, dgf_fail

  /* the dynamic mode set just before matches the static one */
  CHECK 2
  srli t0, s0, 20
  li t2, 5
  remu t0, t0, t2
  fsrm t0
  fdiv.d ft5, fs0, fs5
  fmv.x.d t1, ft5
  beqz t0, 2f
  li t2, 1
  beq t0, t2, 3f
  li t2, 2
  beq t0, t2, 4f
  li t2, 3
  beq t0, t2, 5f
  fdiv.d ft6, fs0, fs5, rmm
  j 6f
2:
  fdiv.d ft6, fs0, fs5, rne
  j 6f
3:
  fdiv.d ft6, fs0, fs5, rtz
  j 6f
4:
  fdiv.d ft6, fs0, fs5, rdn
  j 6f
5:
  fdiv.d ft6, fs0, fs5, rup
6:
  fmv.x.d t2, ft6
  bne t1, t2, dgf_fail
  frflags t1
  ori s3, s3, FLAG_NX
  bne t1, s3, dgf_fail

  /* clear the flags now and then, with a flag-raising operation close behind */
  CHECK 3
  andi t0, s0, 0x300
  bnez t0, 7f
  csrw fflags, zero
  li s3, 0
  andi t0, s0, 0x400
  beqz t0, 7f
  fdiv.d ft0, fs0, fs1
  li s3, FLAG_DZ
7:
  frflags t1
  bne t1, s3, dgf_fail

  addi s1, s1, -1
  bnez s1, round

  /* FS is dirty and SD set */
  CHECK 4
  csrr t0, mstatus
  bgez t0, dgf_fail
  PASS
