/*
 * A drained store stays in the store queue for one cycle after its write
 * lands, so that a load which matched it in DC1 still finds its data in
 * DC2. A load in DC1 in the landing cycle must return the stored bytes,
 * whether it takes them from the entry or from the array.
 *
 * The store's data and the loads' addresses wait for one divide, so the
 * store commits at about the time the loads start. Twelve loads of the
 * stored dword then issue one per cycle, one per two cycles, or as fast as
 * the load pipe takes them, starting 0 to 10 cycles late. A full store and
 * a byte store are swept.
 */
#include "dgf_test.h"

#define TARGET      8
#define DIVIDEND    (TARGET * 7919)
#define DIVISOR     7919

/* byte lane mask, shifted twice so that eight bytes wrap to all ones */
#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))

/* dword after storing the low size bytes of value at byte over old */
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

/* the dword at TARGET as the program has written it */
  .set current, 0

/* one load of the target, then spacing adds on its base */
.macro LOAD_NEXT reg, spacing
  ld \reg, offset(a3)
  .rept \spacing
  addi a3, a3, 1
  .set offset, offset - 1
  .endr
.endm

.macro STEP number, lead, spacing, size, byte
  .set value, (0x1f2e3d4c5b6a7988 * (\number + 5)) ^ (\number << 48)
  .set current, MERGE(current, value, \size, \byte)
  CHECK \number
  li a1, value
  divu t0, s1, s2

  /* store data late, address ready */
  add a1, a1, t0
  sub a1, a1, t0
  .if \size == 8
  sd a1, (TARGET + \byte)(s0)
  .else
  sb a1, (TARGET + \byte)(s0)
  .endif

  /* load addresses from the same divide, lead adds later */
  add a3, s0, t0
  .set offset, 0
  .rept \lead
  addi a3, a3, 1
  .set offset, offset - 1
  .endr
  .irp reg, a2, a4, a5, a6, a7, t1, t2, t3, t4, t5, s3, s4
  LOAD_NEXT \reg, \spacing
  .endr

  li t6, current
  .irp reg, a2, a4, a5, a6, a7, t1, t2, t3, t4, t5, s3, s4
  bne \reg, t6, dgf_fail
  .endr
.endm

/* every lead for one spacing and store */
.macro SWEEP base, spacing, size, byte
  .irp lead, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10
  STEP (\base + \lead), \lead, \spacing, \size, \byte
  .endr
.endm

  .text
  .globl main
main:
  la s0, target
  li s1, DIVIDEND
  li s2, DIVISOR
  sd zero, TARGET(s0)
  fence

  SWEEP 1, 0, 8, 0
  SWEEP 21, 1, 8, 0
  SWEEP 41, 2, 8, 0
  SWEEP 61, 0, 1, 3
  SWEEP 81, 1, 1, 5
  SWEEP 101, 2, 1, 0

  /* the array holds the last value once the queue is empty */
  CHECK 200
  fence
  ld a2, TARGET(s0)
  EXPECT a2, current
  PASS

  .data
  .balign 64
target:
  .zero 64
