/*
 * The store-queue entry of an AMO holds its operand, not the value it
 * writes, so it must never forward. A younger load of the same bytes waits
 * until the AMO has completed and then reads the cache.
 *
 * Each step runs an AMO on the target dword and loads it right behind,
 * with 0 to 8 instructions between them, with the AMO's address or operand
 * late by a divide while the load's address is ready, and with word AMOs
 * read back by dword and by word. The expected memory contents are tracked
 * by the assembler, and every AMO also returns the old value.
 */
#include "dgf_test.h"

#define TARGET      16
#define DIVIDEND    (TARGET * 6007)
#define DIVISOR     6007

/* operations */
#define OP_ADD      0
#define OP_XOR      1
#define OP_OR       2
#define OP_AND      3

/* the dword at TARGET as the program has written it */
  .set current, 0x0badcafe12345678

/* memory after a doubleword AMO */
.macro APPLY op, operand
  .if \op == OP_ADD
  .set result, current + (\operand)
  .elseif \op == OP_XOR
  .set result, current ^ (\operand)
  .elseif \op == OP_OR
  .set result, current | (\operand)
  .elseif \op == OP_AND
  .set result, current & (\operand)
  .endif
.endm

/*
 * amoadd.d with operand at TARGET, then a load of the dword. The AMO's
 * address (late == 1) or operand (late == 2) waits for a divide, and gap
 * independent instructions sit between the two.
 */
.macro STEP_ADD number, operand, late, gap
  CHECK \number
  li a1, \operand
  divu t0, s1, s2
  .if \late == 1
  add a0, s0, t0
  .else
  addi a0, s0, TARGET
  .endif
  .if \late == 2
  add a1, a1, t0
  sub a1, a1, t0
  .endif
  amoadd.d a2, a1, (a0)
  .rept \gap
  addi t2, t2, 1
  .endr
  ld a3, TARGET(s0)
  li t6, current
  bne a2, t6, dgf_fail
  .set current, current + (\operand)
  li t6, current
  bne a3, t6, dgf_fail
.endm

/* another doubleword AMO, then a load */
.macro STEP_OP number, op, operand
  CHECK \number
  li a1, \operand
  addi a0, s0, TARGET
  .if \op == OP_XOR
  amoxor.d a2, a1, (a0)
  .elseif \op == OP_OR
  amoor.d a2, a1, (a0)
  .else
  amoand.d a2, a1, (a0)
  .endif
  ld a3, TARGET(s0)
  li t6, current
  bne a2, t6, dgf_fail
  APPLY \op, \operand
  .set current, result
  li t6, current
  bne a3, t6, dgf_fail
.endm

/* amoadd.w on the low word, then loads of the dword and of both words */
.macro STEP_WORD number, operand
  CHECK \number
  li a1, \operand
  addi a0, s0, TARGET
  amoadd.w a2, a1, (a0)
  ld a3, TARGET(s0)
  lw a4, TARGET(s0)
  lw a5, (TARGET + 4)(s0)
  .set low, current & 0xffffffff
  .set high, (current >> 32) & 0xffffffff
  .set sum, (low + (\operand)) & 0xffffffff
  li t6, ((low ^ 0x80000000) - 0x80000000)
  bne a2, t6, dgf_fail
  .set current, (high << 32) | sum
  li t6, current
  bne a3, t6, dgf_fail
  li t6, ((sum ^ 0x80000000) - 0x80000000)
  bne a4, t6, dgf_fail
  li t6, ((high ^ 0x80000000) - 0x80000000)
  bne a5, t6, dgf_fail
.endm

  .text
  .globl main
main:
  la s0, target
  li s1, DIVIDEND
  li s2, DIVISOR
  li t0, current
  sd t0, TARGET(s0)
  fence

  /* both addresses ready */
  .irp gap, 0, 1, 2, 3, 4, 5, 6, 7, 8
  STEP_ADD (\gap + 1), (0x1111 * (\gap + 1)), 0, \gap
  .endr

  /* AMO address late, load address ready */
  .irp gap, 0, 1, 2, 3, 4, 5, 6, 7, 8
  STEP_ADD (\gap + 11), (0x10000 * (\gap + 3)), 1, \gap
  .endr

  /* AMO operand late */
  .irp gap, 0, 1, 2, 3, 4, 5, 6, 7, 8
  STEP_ADD (\gap + 21), (0x7000000 * (\gap + 5)), 2, \gap
  .endr

  /* other operations */
  STEP_OP 31, OP_XOR, 0x00ff00ff00ff00ff
  STEP_OP 32, OP_OR, 0x0000f0000000f000
  STEP_OP 33, OP_AND, 0xfffff0ffff0fffff
  STEP_OP 34, OP_XOR, 0x5555aaaa5555aaaa

  /* word AMOs, with a carry out of the low word */
  STEP_WORD 41, 0x1234
  STEP_WORD 42, 0x7fffffff
  STEP_WORD 43, 0xfffffff0

  /* one AMO and load in a loop, so the store-set predictor sees them again */
  CHECK 50
  li s3, 0
  li s4, 48
  addi a0, s0, TARGET
  ld s5, TARGET(s0)
1:
  addi a1, s3, 3
  amoadd.d a2, a1, (a0)
  ld a3, TARGET(s0)
  bne a2, s5, dgf_fail
  add s5, s5, a1
  bne a3, s5, dgf_fail
  addi s3, s3, 1
  bltu s3, s4, 1b
  PASS

  .data
  .balign 64
target:
  .zero 64
