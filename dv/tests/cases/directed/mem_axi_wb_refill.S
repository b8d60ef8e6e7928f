// tb-args: +stall_b=99
/*
 * A line that the L2 writes back to memory must not be read from memory
 * again until the write response has arrived, because AXI does not order a
 * read behind a write. The memory model performs a write only when it
 * presents the response, and the B channel is stalled in 99 of 100 cycles,
 * so a fill of A that overtook A's write-back would return the old line.
 *
 * Each trial stores to line A and fences, then reads lines at a 64 KiB
 * stride, which share A's set in the D-cache and in the L2, until A has left
 * both, and loads A as soon as the last of them returns. Every load address
 * carries a data dependence on the load before it, so the misses reach the
 * L2 in a fixed order. The first pass reads sixteen lines, the second from
 * nine to twenty, so that A's write-back falls at a different point of the
 * sweep in each set.
 */
#include "dgf_test.h"

#define L2_STRIDE   0x10000
#define SET_STEP    0x1040
#define MAX_LINES   20

/* the value stored in a pass and a set */
#define VALUE(pass, set) (0x5ca1ab1e0ddba11 ^ ((pass) * 0x3333333300000000) ^ ((set) * 0x0100010001000100))

/* byte lane mask, shifted twice so that eight bytes wrap to all ones */
#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))

/* dword after storing the low size bytes of value at byte over old */
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

/* a3 = a3 + depend - depend, an address that waits for depend */
.macro DEPEND depend
  add a3, a3, \depend
  sub a3, a3, \depend
.endm

/*
 * Store size bytes at byte of A's dword and fence, load count lines of A's
 * L2 set one after the other, then A. The dword must read expected.
 */
.macro TRIAL number, set, size, byte, count, expected
  CHECK \number
  li t0, (\set * SET_STEP)
  add a0, s0, t0
  li a1, VALUE(\number / 100, \set)
  .if \size == 8
  sd a1, \byte(a0)
  .else
  sw a1, \byte(a0)
  .endif
  fence

  li t2, L2_STRIDE
  mv a3, a0
  li t1, 0
  .rept \count
  add a3, a3, t2
  DEPEND t1
  ld t1, 0(a3)
  .endr

  mv a3, a0
  DEPEND t1
  ld a4, 0(a3)
  EXPECT a4, \expected
.endm

.macro PASS_SIXTEEN set
  TRIAL (\set + 1), \set, 8, 0, 16, VALUE(0, \set)
.endm

.macro PASS_SWEEP set
  TRIAL (\set + 101), \set, 4, 4, (9 + \set), MERGE(VALUE(0, \set), VALUE(1, \set), 4, 4)
.endm

  .text
  .globl main
main:
  la s0, axi_lines

  .irp set, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  PASS_SIXTEEN \set
  .endr
  .irp set, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  PASS_SWEEP \set
  .endr

  /* every A once more, after all write-backs */
  fence
  .irp set, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  CHECK (\set + 201)
  li t0, (\set * SET_STEP)
  add a0, s0, t0
  ld a4, 0(a0)
  EXPECT a4, MERGE(VALUE(0, \set), VALUE(1, \set), 4, 4)
  .endr
  PASS

  .section .noinit, "aw", @nobits
  .balign L2_STRIDE
axi_lines:
  .zero (MAX_LINES + 1) * L2_STRIDE
