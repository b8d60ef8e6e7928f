/*
 * Long straight-line blocks of two-source integer operations, multiplies
 * and loads, most of whose sources were written long enough ago to come
 * from the register file, so the read ports are oversubscribed every cycle.
 * One in four sources is a result of the last three operations and comes
 * from the bypass. The same operations are kept as a table, which a simple
 * interpreter replays one at a time on a register image in memory; the two
 * register sets must agree.
 */
#include "dgf_test.h"

#define POOL        24
#define BLOCK       384
#define ROUNDS      4
#define CONSTANTS   64

/* opcodes of the table */
#define OP_ADD      0
#define OP_SUB      1
#define OP_XOR      2
#define OP_OR       3
#define OP_AND      4
#define OP_SLL      5
#define OP_SRL      6
#define OP_SRA      7
#define OP_SLT      8
#define OP_SLTU     9
#define OP_MUL      10
#define OP_SH2ADD   11
#define OP_LD       12
#define OP_ADDW     13
#define OP_COUNT    14

/* pool index to register: x5 to x26, then x28 and x29 */
#define POOL_REGISTER(index) (5 + (index) - ((index) > 21))

  .altmacro

/* one operation into the block and its record into the table */
.macro OPERATION code, rd, rs1, rs2
  .if \code == OP_ADD
  add x\rd, x\rs1, x\rs2
  .elseif \code == OP_SUB
  sub x\rd, x\rs1, x\rs2
  .elseif \code == OP_XOR
  xor x\rd, x\rs1, x\rs2
  .elseif \code == OP_OR
  or x\rd, x\rs1, x\rs2
  .elseif \code == OP_AND
  and x\rd, x\rs1, x\rs2
  .elseif \code == OP_SLL
  sll x\rd, x\rs1, x\rs2
  .elseif \code == OP_SRL
  srl x\rd, x\rs1, x\rs2
  .elseif \code == OP_SRA
  sra x\rd, x\rs1, x\rs2
  .elseif \code == OP_SLT
  slt x\rd, x\rs1, x\rs2
  .elseif \code == OP_SLTU
  sltu x\rd, x\rs1, x\rs2
  .elseif \code == OP_MUL
  mul x\rd, x\rs1, x\rs2
  .elseif \code == OP_SH2ADD
  sh2add x\rd, x\rs1, x\rs2
  .elseif \code == OP_LD
  ld x\rd, (\rs2 * 8)(x30)
  .else
  addw x\rd, x\rs1, x\rs2
  .endif
  .pushsection .rodata.operations, "a", @progbits
  .byte \code, \rd, \rs1, \rs2
  .popsection
.endm

/* linear congruential sequence evaluated by the assembler */
  .set seed, 12345
.macro NEXT
  .set seed, (seed * 1103515245 + 12345) % 2147483648
.endm

/* distance back to a source: 8 to 23 operations, or 1 to 3 */
.macro PICK_DISTANCE name
  NEXT
  .if ((seed >> 16) % 4) == 0
  .set \name, 1 + ((seed >> 8) % 3)
  .else
  .set \name, 8 + ((seed >> 8) % 16)
  .endif
.endm

.macro BLOCK_BODY
  .set position, 0
  .rept BLOCK
  NEXT
  .set code, (seed >> 12) % OP_COUNT
  PICK_DISTANCE back1
  PICK_DISTANCE back2
  .set rd, POOL_REGISTER(position % POOL)
  .set rs1, POOL_REGISTER((position + POOL * 2 - back1) % POOL)
  .set rs2, POOL_REGISTER((position + POOL * 2 - back2) % POOL)
  .if code == OP_LD
  NEXT
  .set rs2, (seed >> 10) % CONSTANTS
  .endif
  OPERATION %code, %rd, %rs1, %rs2
  .set position, position + 1
  .endr
.endm

  .text
  .globl main
main:
  /* pool registers and their image start from the same values */
  la a0, initial
  la a1, image
  li a2, 0
1:
  slli t0, a2, 3
  add t1, a0, t0
  ld t2, 0(t1)
  add t1, a1, t0
  sd t2, 0(t1)
  addi a2, a2, 1
  li t0, 32
  bltu a2, t0, 1b

  la x30, constants
  la s11, saved
  sd x30, 0(s11)
  la x31, initial
  .irp index, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 28, 29
  ld x\index, (\index * 8)(x31)
  .endr
  li x31, ROUNDS
  sd x31, 8(s11)

  .pushsection .rodata.operations, "a", @progbits
  .balign 4
operations:
  .popsection

  .balign 64
block:
  BLOCK_BODY
  la s11, saved
  ld x31, 8(s11)
  addi x31, x31, -1
  sd x31, 8(s11)
  bnez x31, block

  /* pool registers out */
  la x31, actual
  .irp index, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 28, 29
  sd x\index, (\index * 8)(x31)
  .endr

  /* replay the table on the image */
  la s0, image
  la s1, constants
  li s2, ROUNDS
replay:
  la s3, operations
  li s4, BLOCK
step:
  lbu a0, 0(s3)
  lbu a1, 1(s3)
  lbu a2, 2(s3)
  lbu a3, 3(s3)
  slli a2, a2, 3
  add a2, a2, s0
  ld a4, 0(a2)
  slli a5, a3, 3
  add a6, a5, s0
  ld a6, 0(a6)

  li t0, OP_ADD
  beq a0, t0, do_add
  li t0, OP_SUB
  beq a0, t0, do_sub
  li t0, OP_XOR
  beq a0, t0, do_xor
  li t0, OP_OR
  beq a0, t0, do_or
  li t0, OP_AND
  beq a0, t0, do_and
  li t0, OP_SLL
  beq a0, t0, do_sll
  li t0, OP_SRL
  beq a0, t0, do_srl
  li t0, OP_SRA
  beq a0, t0, do_sra
  li t0, OP_SLT
  beq a0, t0, do_slt
  li t0, OP_SLTU
  beq a0, t0, do_sltu
  li t0, OP_MUL
  beq a0, t0, do_mul
  li t0, OP_SH2ADD
  beq a0, t0, do_sh2add
  li t0, OP_LD
  beq a0, t0, do_ld
  li t0, OP_ADDW
  beq a0, t0, do_addw
  CHECK 1
  FAIL

do_add:
  add a7, a4, a6
  j write
do_sub:
  sub a7, a4, a6
  j write
do_xor:
  xor a7, a4, a6
  j write
do_or:
  or a7, a4, a6
  j write
do_and:
  and a7, a4, a6
  j write
do_sll:
  sll a7, a4, a6
  j write
do_srl:
  srl a7, a4, a6
  j write
do_sra:
  sra a7, a4, a6
  j write
do_slt:
  slt a7, a4, a6
  j write
do_sltu:
  sltu a7, a4, a6
  j write
do_mul:
  mul a7, a4, a6
  j write
do_sh2add:
  slli a7, a4, 2
  add a7, a7, a6
  j write
do_ld:
  add a7, s1, a5
  ld a7, 0(a7)
  j write
do_addw:
  add a7, a4, a6
  sext.w a7, a7

write:
  slli a1, a1, 3
  add a1, a1, s0
  sd a7, 0(a1)
  addi s3, s3, 4
  addi s4, s4, -1
  bnez s4, step
  addi s2, s2, -1
  bnez s2, replay

  /* every pool register against the image, and a spread of values */
  CHECK 2
  la s3, actual
  li a0, 5
  li s5, 0
  li s6, 0
compare:
  li t0, 27
  beq a0, t0, 2f
  slli t0, a0, 3
  add t1, s3, t0
  ld t1, 0(t1)
  add t2, s0, t0
  ld t2, 0(t2)
  bne t1, t2, dgf_fail
  xor s5, s5, t1
  sltiu t1, t1, 2
  add s6, s6, t1
2:
  addi a0, a0, 1
  li t0, 30
  bltu a0, t0, compare

  /* most registers hold more than a flag at the end */
  CHECK 3
  beqz s5, dgf_fail
  li t0, POOL / 2
  bgeu s6, t0, dgf_fail
  PASS

  .data
  .balign 8
initial:
  .set seed, 777
  .rept 32
  NEXT
  .set high, seed
  NEXT
  .dword (high << 33) ^ (seed << 2) ^ 0x5bd1e995
  .endr

constants:
  .rept CONSTANTS
  NEXT
  .set high, seed
  NEXT
  .dword (high << 31) ^ seed ^ 0x27d4eb2f165667c5
  .endr

  .bss
  .balign 8
image:
  .zero 32 * 8
actual:
  .zero 32 * 8
saved:
  .zero 16
