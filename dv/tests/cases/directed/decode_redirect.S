/*
 * Direct jumps and calls that the predictor has never seen, so decode must
 * redirect fetch to each one's target. A zero word (an illegal instruction)
 * follows every taken jump and ends the test if fetch runs past it. Then
 * code is rewritten in place under fence.i, which leaves the predictor's
 * entries for the old code: jumps with new targets, new jumps where none
 * were taken before, and plain instructions where jumps used to be.
 */
#include "dgf_test.h"

#define CELLS      16
#define CELL_BYTES 16
#define CODE_BYTES (CELLS * CELL_BYTES + 16)

/* one forward jump, call and backward jump, each executed once */
.macro FRESH_CELL
  addi s0, s0, 1
  j 1f
  .word 0
1:
  .option push
  .option norvc
  j 2f
  .option pop
  .word 0
2:
  jal ra, 3f
  addi s1, s1, 1
  j 4f
  .word 0
3:
  addi s2, s2, 3
  ret
  .word 0
5:
  addi s3, s3, 1
  j 6f
  .word 0
4:
  j 5b
  .word 0
6:
.endm

  .text
  .globl main
main:
  mv s9, ra
  li s0, 0
  li s1, 0
  li s2, 0
  li s3, 0

  CHECK 1
  .rept 48
  FRESH_CELL
  .endr
  EXPECT s0, 48
  EXPECT s1, 48
  EXPECT s2, 48 * 3
  EXPECT s3, 48

  /* the same patterns at every halfword offset of a block */
  CHECK 2
  .irp lead, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .balign 32
  .rept \lead
  c.nop
  .endr
  FRESH_CELL
  .endr
  EXPECT s0, 48 + 15
  EXPECT s1, 48 + 15
  EXPECT s2, (48 + 15) * 3
  EXPECT s3, 48 + 15

  /* code rewritten in place: every other cell, then every cell, then none */
  CHECK 3
  la a0, template_even
  call install
  li s4, 3
1:
  call run_code
  li t0, 64
  bne a0, t0, dgf_fail
  addi s4, s4, -1
  bnez s4, 1b

  CHECK 4
  la a0, template_all
  call install
  li s4, 2
1:
  call run_code
  li t0, 13600
  bne a0, t0, dgf_fail
  addi s4, s4, -1
  bnez s4, 1b

  CHECK 5
  la a0, template_none
  call install
  li s4, 2
1:
  call run_code
  EXPECT a0, 16
  EXPECT a1, 32
  EXPECT a2, 48
  addi s4, s4, -1
  bnez s4, 1b

  CHECK 6
  la a0, template_even
  call install
  call run_code
  li t0, 64
  bne a0, t0, dgf_fail

  mv ra, s9
  li a0, 0
  ret

/* copy the template at a0 over the code area and synchronize fetch */
install:
  la t0, code_area
  li t1, CODE_BYTES
1:
  ld t2, 0(a0)
  sd t2, 0(t0)
  addi a0, a0, 8
  addi t0, t0, 8
  addi t1, t1, -8
  bnez t1, 1b
  fence.i
  ret

run_code:
  mv s5, ra
  li a0, 0
  li a1, 0
  li a2, 0
  la t0, code_area
  jalr ra, 0(t0)
  mv ra, s5
  ret

/*
 * Templates of 16 cells of four 32-bit words and a return, copied as data.
 * Relaxation and compression stay off so every cell keeps its size.
 */
  .section .rodata.templates, "a", @progbits
  .option push
  .option norvc
  .option norelax
  .balign 8
template_even:
  .set cell, 0
  .rept CELLS
  addi a0, a0, cell + 1
  jal zero, . + 28
  .word 0
  .word 0
  .set cell, cell + 1
  .endr
  ret
  .word 0
  .word 0
  .word 0

template_all:
  .set cell, 0
  .rept CELLS
  addi a0, a0, (cell + 1) * 100
  jal zero, . + 12
  .word 0
  .word 0
  .set cell, cell + 1
  .endr
  ret
  .word 0
  .word 0
  .word 0

template_none:
  .rept CELLS
  addi a0, a0, 1
  addi a1, a1, 2
  addi a2, a2, 3
  nop
  .endr
  ret
  .word 0
  .word 0
  .word 0
  .option pop

  .bss
  .balign 64
code_area:
  .zero CODE_BYTES
