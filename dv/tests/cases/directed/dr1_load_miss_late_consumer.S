/*
 * A load that misses must cancel its speculative wakeup everywhere, so a
 * consumer dispatched long after the miss still waits for the data, and a
 * consumer in dispatch while its producer wakes up must not miss the wakeup.
 * Every line of the cold pages is touched here for the first time.
 */
#include "dgf_test.h"

/* the dword at index i of the cold pages holds COLD_BASE + i * COLD_STEP */
#define COLD_BASE  0x5a000000
#define COLD_STEP  0x9e37
#define NODES      64
#define NODE_BYTES 64

/* expected cold value of index into reg, computed without memory */
.macro COLD_VALUE reg, index
  li \reg, \index
  li t6, COLD_STEP
  mul \reg, \reg, t6
  li t6, COLD_BASE
  add \reg, \reg, t6
.endm

/* independent work that keeps dispatch busy, checked through t1 */
.macro FILLER count
  .rept \count
  addi t1, t1, 1
  xor t2, t2, t3
  .endr
.endm

/*
 * Load a cold dword, run count filler pairs, then use the value in several
 * kinds of consumer. Each consumer's result is checked against the value
 * computed from the index.
 */
.macro LATE number, index, count
  CHECK \number
  la a0, cold_page
  li a2, (\index * 8)
  add a0, a0, a2
  li t1, 0
  li t2, 0
  li t3, \number
  ld a1, 0(a0)
  FILLER \count
  add a3, a1, a1
  mul a4, a1, a1
  andi a5, a1, 0x7f8
  add a5, a5, s0
  ld a5, 0(a5)
  sd a1, 0(s1)
  beq a1, zero, dgf_fail
  EXPECT t1, \count
  COLD_VALUE t4, \index
  bne a1, t4, dgf_fail
  slli t3, t4, 1
  bne a3, t3, dgf_fail
  mul t3, t4, t4
  bne a4, t3, dgf_fail
  ld t3, 0(s1)
  bne t3, t4, dgf_fail
  andi t3, t4, 0x7f8
  srli t3, t3, 3
  COLD_VALUE t4, 0
  li t6, COLD_STEP
  mul t3, t3, t6
  add t3, t3, t4
  bne a5, t3, dgf_fail
.endm

/*
 * Producer and consumer separated by gap independent instructions. Each
 * load goes to a new line of the near pages, in an order that no stream or
 * stride prefetch follows.
 */
  .set near_count, 0
.macro NEAR_LOAD lead, gap
  .set near_offset, ((near_count * 37) % 64) * 64 + (near_count / 64) * 4096
  .balign 32
  la a0, near_pages + near_offset
  .rept \lead
  addi t2, t2, 1
  .endr
  ld a1, 0(a0)
  .rept \gap
  addi t2, t2, 1
  .endr
  add a3, a1, s3
  COLD_VALUE t4, (near_offset / 8)
  add t4, t4, s3
  bne a3, t4, dgf_fail
  .set near_count, near_count + 1
.endm

.macro NEAR_MUL lead, gap
  .balign 32
  .rept \lead
  addi t2, t2, 1
  .endr
  mul a1, s4, s5
  .rept \gap
  addi t2, t2, 1
  .endr
  add a3, a1, s3
  EXPECT a3, (0x12345 * 0x6789 + 77)
.endm

.macro NEAR_ALU lead, gap
  .balign 32
  .rept \lead
  addi t2, t2, 1
  .endr
  sub a1, s4, s5
  .rept \gap
  addi t2, t2, 1
  .endr
  add a3, a1, s3
  EXPECT a3, (0x12345 - 0x6789 + 77)
.endm

/* every gap from zero to eleven, at four starting offsets */
.macro NEAR_SWEEP kind
  .irp lead, 0, 1, 2, 3
  .irp gap, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  \kind \lead, \gap
  .endr
  .endr
.endm

  .text
  .globl main
main:
  la s0, cold_page
  la s1, scratch
  li s3, 77
  li s4, 0x12345
  li s5, 0x6789

  /* a miss, then a consumer 0 to 240 instructions later */
  LATE 1, 7, 0
  LATE 2, 301, 2
  LATE 3, 93, 10
  LATE 4, 421, 20
  LATE 5, 170, 40
  LATE 6, 650, 60
  LATE 7, 244, 80
  LATE 8, 899, 120
  LATE 9, 517, 10
  LATE 10, 1010, 40

  /* the same lines again, now hits */
  LATE 11, 7, 0
  LATE 12, 301, 20
  LATE 13, 899, 120

  /* producer and consumer in the same and in consecutive groups */
  CHECK 20
  NEAR_SWEEP NEAR_LOAD
  CHECK 21
  NEAR_SWEEP NEAR_LOAD
  CHECK 22
  NEAR_SWEEP NEAR_MUL
  CHECK 23
  NEAR_SWEEP NEAR_ALU

  /*
   * Load, use, load through a ring of one node a line. Each node holds the
   * distance to the next one and a value. The first walk misses on every
   * node and the second hits.
   */
  la s2, chain
  li s6, 0
  li s7, 2 * NODES
  mv a0, s2
  li a1, 0
1:
  ld t0, 0(a0)
  ld t1, 8(a0)
  add a0, a0, t0
  add a1, a1, t1
  ld t0, 0(a0)
  ld t1, 8(a0)
  add a0, a0, t0
  add a1, a1, t1
  addi s6, s6, 2
  bltu s6, s7, 1b

  /* the ring visits every node once per walk */
  CHECK 30
  bne a0, s2, dgf_fail
  CHECK 31
  li t0, 0
  li t1, 0
2:
  mul t2, t0, t0
  addi t2, t2, 3
  add t1, t1, t2
  addi t0, t0, 1
  li t2, NODES
  bltu t0, t2, 2b
  slli t1, t1, 1
  bne a1, t1, dgf_fail

  /* index, shift, load with no slack between them */
  CHECK 32
  mv a0, s2
  li a1, 0
  li s6, 0
3:
  ld t0, 16(a0)
  slli t0, t0, 6
  add t0, t0, s2
  ld t1, 8(t0)
  add a1, a1, t1
  mv a0, t0
  addi s6, s6, 1
  li t2, NODES
  bltu s6, t2, 3b
  bne a0, s2, dgf_fail
  li t0, 0
  li t3, 0
4:
  mul t2, t0, t0
  addi t2, t2, 3
  add t3, t3, t2
  addi t0, t0, 1
  li t2, NODES
  bltu t0, t2, 4b
  bne a1, t3, dgf_fail

  PASS

  .data
  .balign 4096
cold_page:
  .set index, 0
  .rept 1024
  .dword COLD_BASE + index * COLD_STEP
  .set index, index + 1
  .endr

/* node n links to (5n + 1) mod 64, a single cycle through all 64 */
  .balign 4096
chain:
  .set node, 0
  .rept NODES
  .dword (((node * 5 + 1) % NODES) - node) * NODE_BYTES
  .dword node * node + 3
  .dword (node * 5 + 1) % NODES
  .dword 0, 0, 0, 0, 0
  .set node, node + 1
  .endr

  .balign 4096
near_pages:
  .set index, 0
  .rept 1024
  .dword COLD_BASE + index * COLD_STEP
  .set index, index + 1
  .endr

  .bss
  .balign 64
scratch:
  .zero 64
