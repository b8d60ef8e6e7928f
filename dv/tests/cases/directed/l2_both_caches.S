/*
 * Code of 1,024 lines, twice the I-cache, where every line loads the next
 * line of a buffer twice the D-cache. Each code line also loads the two
 * code lines after it, so in the first pass, when every line misses in the
 * L2, a fetch and a load can wait on the same L2 miss. From the second pass
 * on the I-cache misses on every line and hits in the L2, while the buffer
 * loads train the prefetcher, whose far prefetches the L2 answers at once.
 */
#include "dgf_test.h"

#define CODE_LINES    1024
#define LINE_BYTES    64
#define BUFFER_BYTES  (CODE_LINES * LINE_BYTES)
#define STRIDE        LINE_BYTES
#define PASSES        4

  .text
  .globl main
main:
  CHECK 1
  la s3, buffer
  li s1, STRIDE
  li s2, BUFFER_BYTES - 1

  /* line j holds 3j + 1 in its first dword */
  li t0, 0
  li t1, 1
  li s5, 0
  li t3, CODE_LINES
1:
  add t2, s3, t0
  sd t1, 0(t2)
  add s5, s5, t1
  addi t1, t1, 3
  addi t0, t0, LINE_BYTES
  addi t3, t3, -1
  bnez t3, 1b
  fence

  /* each pass visits every line once */
  li t0, PASSES
  mul s5, s5, t0
  li s0, 0
  li a2, 0
  li s4, PASSES
  .option push
  .option norvc
  .balign LINE_BYTES
.Lpass:
  .rept CODE_LINES
  auipc t3, 0
  ld t4, LINE_BYTES(t3)
  ld t5, 2 * LINE_BYTES(t3)
  xor s6, s6, t4
  xor s6, s6, t5
  add t2, s3, a2
  ld t1, 0(t2)
  add s0, s0, t1
  add a2, a2, s1
  and a2, a2, s2
  .balign LINE_BYTES
  .endr
  addi s4, s4, -1
  beqz s4, .Ldone
  j .Lpass
  .option pop

.Ldone:
  CHECK 2
  bnez a2, dgf_fail
  CHECK 3
  bne s0, s5, dgf_fail
  PASS

  .section .noinit, "aw", @nobits
  .balign BUFFER_BYTES
buffer:
  .zero BUFFER_BYTES
