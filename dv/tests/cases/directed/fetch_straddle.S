/*
 * Branches and jumps, 16- and 32-bit, at every halfword of a 32-byte fetch
 * block, each with its target at another halfword. A 32-bit branch at byte
 * 30, and a 32-bit instruction after it or at its target at byte 30,
 * straddles two blocks. Some sites follow a short period that the predictor
 * learns and the others a xorshift bit, so straddling branches are both
 * predicted taken and mispredicted.
 */
#include "dgf_test.h"

#define ROUNDS 48

/* kinds of site */
#define BRANCH32 0
#define BRANCH16 1
#define JUMP32   2
#define JUMP16   3

.macro PAD halfwords
  .rept \halfwords
  c.nop
  .endr
.endm

/*
 * a2 decides the conditional kinds. s1 gains 1 on the fall-through path and
 * 2 at the target, and s4 gains the same without a branch.
 */
.macro SITE offset, target, kind
  .if (\offset / 2) % 2
  andi a2, s6, 1 << ((\offset / 4) % 8)
  .else
  andi a2, s7, 1 << ((\offset / 4) % 4)
  .endif
  .if \kind == JUMP32 || \kind == JUMP16
  addi s4, s4, 2
  .else
  sltu t0, zero, a2
  addi t0, t0, 1
  add s4, s4, t0
  .endif

  .balign 32
  PAD \offset / 2
  .if \kind == BRANCH32
  .option push
  .option norvc
  bnez a2, 1f
  .option pop
  .elseif \kind == BRANCH16
  c.bnez a2, 1f
  .elseif \kind == JUMP32
  .option push
  .option norvc
  jal zero, 1f
  .option pop
  .else
  c.j 1f
  .endif

  .option push
  .option norvc
  addi s0, s0, 1
  .option pop
  c.addi s1, 1
  j 2f

  .balign 32
  PAD \target / 2
1:
  .option push
  .option norvc
  addi s0, s0, \offset + 100
  .option pop
  c.addi s1, 2
2:
.endm

  .text
  .globl main
main:
  li s0, 0
  li s1, 0
  li s4, 0
  li s5, ROUNDS
  li s6, 0x2545f4914f6cdd1d
  li s7, 0

.Lround:
  slli t1, s6, 13
  xor s6, s6, t1
  srli t1, s6, 7
  xor s6, s6, t1
  slli t1, s6, 17
  xor s6, s6, t1
  addi s7, s7, 1

  .irp offset, 0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 30
  .irp kind, BRANCH32, BRANCH16, JUMP32, JUMP16
  SITE \offset, ((\offset * 5 + 30 + \kind * 2) % 32), \kind
  .endr
  .endr

  addi s5, s5, -1
  beqz s5, .Ldone
  j .Lround

.Ldone:
  CHECK 1
  bne s1, s4, dgf_fail
  PASS
