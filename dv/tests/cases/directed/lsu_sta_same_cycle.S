/*
 * A load whose address is ready runs ahead of an older store whose address
 * comes from a divide. When the store's address is computed it must find
 * the load wherever the load is, including a load in DC1 in the same cycle,
 * and the load must end up with the store's bytes after the flush.
 *
 * The first sweep puts 0 to 16 independent instructions between the store
 * and the load. The others start both addresses from one divide and delay
 * the store's address, or the load's, by a chain of dependent adds, so that
 * the store address is computed in every cycle from well before the load's
 * address generation to well after its write-back. Every step has its own
 * code, so the store-set predictor is not trained by an earlier step.
 */
#include "dgf_test.h"

#define TARGET      8
#define DIVIDEND    (TARGET * 9973)
#define DIVISOR     9973

/* byte lane mask, shifted twice so that eight bytes wrap to all ones */
#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))

/* dword after storing the low size bytes of value at byte over old */
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

/* the dword at TARGET as the program has written it */
  .set current, 0

/*
 * Store size bytes of a fresh value at byte of the target dword, with the
 * address late by a divide and store_delay adds, then gap independent
 * instructions, then load the dword with its address late by load_delay
 * adds after the same divide, or ready when load_delay is negative.
 */
.macro STEP number, gap, store_delay, load_delay, size, byte
  .set value, (0x0123456789abcdef * (\number + 3)) ^ (\number << 40)
  .set current, MERGE(current, value, \size, \byte)
  CHECK \number
  li a1, value
  mv a3, s0
  divu t0, s1, s2
  add a0, s0, t0
  .rept \store_delay
  addi a0, a0, 1
  .endr
  .if \size == 8
  sd a1, (\byte - \store_delay)(a0)
  .else
  sw a1, (\byte - \store_delay)(a0)
  .endif
  .rept \gap
  addi t2, t2, 1
  .endr
  .if \load_delay >= 0
  add a3, s0, t0
  .rept \load_delay
  addi a3, a3, 1
  .endr
  ld a2, (-\load_delay)(a3)
  .else
  ld a2, TARGET(a3)
  .endif
  EXPECT a2, current
.endm

  .text
  .globl main
main:
  la s0, target
  li s1, DIVIDEND
  li s2, DIVISOR
  sd zero, TARGET(s0)
  fence

  /* load ready, 0 to 16 instructions behind the store */
  .irp gap, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
  STEP (\gap + 1), \gap, 0, -1, 8, 0
  STEP (\gap + 21), \gap, 0, -1, 4, 4
  .endr

  /* both from the divide, store address later by 0 to 16 cycles */
  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
  STEP (\delay + 41), 0, \delay, 0, 8, 0
  STEP (\delay + 61), 0, \delay, 0, 4, 0
  .endr

  /* load address later than the store's by 1 to 4 cycles */
  .irp delay, 1, 2, 3, 4
  STEP (\delay + 80), 0, 0, \delay, 8, 0
  STEP (\delay + 90), 0, 0, \delay, 4, 4
  .endr

  /* the same, with the divide on the hot path of a loop */
  CHECK 100
  li s3, 0
  li s4, 64
  li s5, 0x2468ace013579bdf
1:
  add a1, s5, s3
  divu t0, s1, s2
  add a0, s0, t0
  sd a1, 0(a0)
  ld a2, TARGET(s0)
  bne a1, a2, dgf_fail
  addi s3, s3, 1
  bltu s3, s4, 1b
  PASS

  .data
  .balign 64
target:
  .zero 64
