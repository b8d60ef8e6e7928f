/*
 * A store whose address waits for a load miss, then a younger load of the
 * same bytes with its address ready. The store-set predictor has not seen
 * the pair, so the load runs first and reads the old bytes. The store's
 * address search must mark it, and the load must return the store's data
 * after the flush at the head.
 *
 * Every step writes known values into the target dword and its neighbour
 * and fences, then reads the store's offset from a line not touched
 * before. Store and load sizes vary, and a second load of the neighbour,
 * which the store does not overlap, must keep the old value. Each step has
 * its own code, so no step trains the predictor for another.
 */
#include "dgf_test.h"

#define LINE_BYTES  64
#define COLD_LINES  64

/* offset of the target dword that cold line L names */
#define TARGET(line) (8 * ((line) % 8))

/* byte lane mask, shifted twice so that eight bytes wrap to all ones */
#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))

/* dword after storing the low size bytes of value at byte over old */
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

/* value of the size bytes at byte of dword, sign-extended */
#define FIELD(dword, size, byte) (((((dword) >> (8 * (byte))) & LANES(size, 0)) ^ (1 << (8 * (size) - 1))) - (1 << (8 * (size) - 1)))

/* store and load sizes */
#define KIND_DWORD  0
#define KIND_MERGE  1
#define KIND_HALF   2

.macro STEP number, line, kind, gap
  .set old, 0x3c3c3c3c3c3c3c3c ^ (\number * 0x0102040810204080)
  .set neighbour, ~old
  .set value, 0x8877665544332211 + (\number << 36)
  .set target, TARGET(\line)
  .if \kind == KIND_DWORD
  .set expected, value
  .elseif \kind == KIND_MERGE
  .set expected, MERGE(old, value, 4, 4)
  .else
  .set expected, FIELD(value, 4, 4)
  .endif

  CHECK \number
  li t0, old
  sd t0, target(s0)
  li t0, neighbour
  sd t0, (target ^ 8)(s0)
  fence

  /* the store's address comes from a miss */
  li t0, (\line * LINE_BYTES)
  add a0, s1, t0
  ld t0, 0(a0)
  add a1, s0, t0
  li a2, value
  .if \kind == KIND_MERGE
  sw a2, 4(a1)
  .else
  sd a2, 0(a1)
  .endif
  .rept \gap
  addi t2, t2, 1
  .endr

  /* loads with ready addresses */
  .if \kind == KIND_HALF
  lw a3, (target + 4)(s0)
  .else
  ld a3, target(s0)
  .endif
  ld a4, (target ^ 8)(s0)
  li t6, expected
  bne a3, t6, dgf_fail
  li t6, neighbour
  bne a4, t6, dgf_fail
.endm

  .text
  .globl main
main:
  la s0, target_dwords
  la s1, cold_page

  /* lines in an order that no prefetcher follows */
  .irp step, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35
  STEP (\step + 1), ((\step * 37) % COLD_LINES), (\step % 3), ((\step / 3) % 4)
  .endr
  PASS

  .data
  .balign 64
target_dwords:
  .zero 64

/* every dword of line L holds TARGET(L) */
  .balign 4096
cold_page:
  .set line, 0
  .rept COLD_LINES
  .rept (LINE_BYTES / 8)
  .dword TARGET(line)
  .endr
  .set line, line + 1
  .endr
