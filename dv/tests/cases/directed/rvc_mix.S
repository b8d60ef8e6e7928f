/*
 * Dense mixed 16- and 32-bit code. The same sequence is placed many times
 * at shifting halfword offsets, so its 32-bit instructions straddle 32-byte
 * fetch blocks in every position, and once across a 4 KiB page boundary.
 * Each copy must leave the same registers as the sequence assembled without
 * compressed instructions.
 */
#include "dgf_test.h"

#define COPIES 24

/* registers a0 to a5 from fixed values, s0 at the scratch area */
.macro INIT
  la s0, scratch
  li a0, 0x0123456789abcdef
  li a1, 0x1111
  li a2, -77
  li a3, 0x7fffffff
  li a4, 0x5555aaaa5555aaaa
  li a5, 3
.endm

/* the sequence under test, compressed wherever the assembler can */
.macro BODY
  addi a0, a0, 7
  slli a1, a0, 3
  add a1, a1, a2
  xor a2, a2, a1
  li a3, 21
  addiw a3, a3, -5
  sub a4, a4, a3
  lui a5, 0x12
  addi a5, a5, 1234
  or a0, a0, a5
  srli a5, a5, 3
  and a4, a4, a0
  sd a0, 0(s0)
  sd a1, 8(s0)
  ld a3, 0(s0)
  add a3, a3, a4
  sw a2, 16(s0)
  lw a5, 16(s0)
  mul a2, a2, a3
  beqz a5, 1f
  addi a4, a4, -3
1:
  andi a1, a1, -16
  subw a0, a0, a1
  addw a1, a1, a2
  srai a2, a2, 7
  mv a3, a2
  xori a3, a3, 0x5a5
  bnez a3, 2f
  li a0, 0
2:
  slli a4, a4, 13
  add a4, a4, a0
  j 3f
  li a1, 0
3:
  lui a3, 0xfffe1
  sraiw a3, a3, 4
  sub a0, a0, a3
  ld a5, 8(s0)
  addi sp, sp, 32
  addi sp, sp, -32
  sd a5, 24(s0)
  ld a2, 24(s0)
  andi a2, a2, 31
  sll a5, a5, a2
  xor a5, a5, a4
.endm

/* three short instructions, then a long one at the next halfword */
.macro LEAD
  addi a0, a0, 1
  addi a1, a1, 2
  addi a2, a2, 3
  .option push
  .option norvc
  addi a3, a3, 1000
  .option pop
.endm

/* fold a0 to a5 into t0 */
.macro FOLD
  xor t0, a0, a1
  slli t0, t0, 1
  add t0, t0, a2
  xor t0, t0, a3
  slli t0, t0, 1
  add t0, t0, a4
  xor t0, t0, a5
.endm

.macro RUN entry
  INIT
  call \entry
  FOLD
.endm

  .text
  .globl main
main:
  /* expected values from the uncompressed copies */
  RUN wide_body
  mv s2, t0
  RUN wide_lead
  mv s3, t0

  /* every compressed copy */
  CHECK 1
  la s4, entries
  li s5, COPIES
1:
  ld s6, 0(s4)
  INIT
  jalr s6
  FOLD
  bne t0, s2, dgf_fail
  addi s4, s4, 8
  addi s5, s5, -1
  bnez s5, 1b

  /* a long instruction across the page boundary */
  CHECK 2
  RUN page_entry
  bne t0, s3, dgf_fail
  PASS

  .option push
  .option norvc
wide_body:
  BODY
  ret
wide_lead:
  LEAD
  BODY
  ret
  .option pop

/*
 * The copies at every shift of one to seven halfwords. Linker relaxation
 * stays off here, because it would move the page boundary under the .org.
 */
  .section .text.copies, "ax", @progbits
  .option norelax
  .balign 4096
  .irp copy, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  .rept (\copy % 8)
  c.nop
  .endr
copy_entry_\copy:
  BODY
  ret
  .endr

/* 32-bit code across the next page boundary */
  .org 8192 - 8
page_entry:
  LEAD
  BODY
  ret

  .section .rodata
  .balign 8
entries:
  .irp copy, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  .dword copy_entry_\copy
  .endr

  .bss
  .balign 64
scratch:
  .zero 64
