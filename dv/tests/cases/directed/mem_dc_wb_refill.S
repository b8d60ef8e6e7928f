/*
 * A dirty line that the D-cache has just evicted sits in its write-back
 * buffer until the L2 takes it. A load of that line in the meantime must
 * wait for the L2 to take the write-back and then return the stored data.
 *
 * Each trial stores to line A and fences, so that A is dirty in the D-cache,
 * then loads more lines of A's set until A is evicted, and loads A as soon
 * as the last of them returns. The address of every load carries a data
 * dependence on the load before it (or on all of them), so the order of
 * the misses is fixed. Three passes over sixteen sets store a doubleword,
 * a word and a byte, and the expected contents are tracked by the
 * assembler.
 */
#include "dgf_test.h"

#define WAY_STRIDE  4096
#define LINE_BYTES  64
#define MAX_LINES   11

/* mode of the sweep */
#define CHAINED     0
#define PARALLEL    1

/* the value stored in a pass and a set */
#define VALUE(pass, set) (0x0f1e2d3c4b5a6978 ^ ((pass) * 0x1111111100000000) ^ ((set) * 0x0001000100010001))

/* the dword of A in a set, one per set and never the same column twice */
#define DWORD_OFFSET(set) ((set) * LINE_BYTES + 8 * ((set) % 8))

/* a3 = a3 + depend - depend, an address that waits for depend */
.macro DEPEND depend
  add a3, a3, \depend
  sub a3, a3, \depend
.endm

/*
 * Store size bytes at byte of A's dword and fence, load count other lines
 * of the set, then A. The dword must read expected.
 */
.macro TRIAL number, set, size, byte, count, mode, expected
  CHECK \number
  li t0, DWORD_OFFSET(\set)
  add a0, s0, t0
  li a1, VALUE(\number / 100, \set)
  .if \size == 8
  sd a1, \byte(a0)
  .elseif \size == 4
  sw a1, \byte(a0)
  .else
  sb a1, \byte(a0)
  .endif
  fence

  li t2, WAY_STRIDE
  mv a3, a0
  li t1, 0
  .if \mode == CHAINED
  .rept \count
  add a3, a3, t2
  DEPEND t1
  ld t1, 0(a3)
  .endr
  .else
  .rept \count
  add a3, a3, t2
  ld t4, 0(a3)
  add t1, t1, t4
  .endr
  .endif

  mv a3, a0
  DEPEND t1
  ld a4, 0(a3)
  EXPECT a4, \expected

  /* once more from the array after the write-back has settled */
  fence
  ld a4, 0(a0)
  EXPECT a4, \expected
.endm

/* byte lane mask, shifted twice so that eight bytes wrap to all ones */
#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))

/* dword after storing the low size bytes of value at byte over old */
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

.macro PASS_DWORD set
  TRIAL (\set + 1), \set, 8, 0, 8, CHAINED, VALUE(0, \set)
.endm

.macro PASS_WORD set
  TRIAL (\set + 101), \set, 4, 4, 8, PARALLEL, MERGE(VALUE(0, \set), VALUE(1, \set), 4, 4)
.endm

.macro PASS_BYTE set
  TRIAL (\set + 201), \set, 1, (\set % 8), (8 + \set % 4), CHAINED, MERGE(MERGE(VALUE(0, \set), VALUE(1, \set), 4, 4), VALUE(2, \set), 1, (\set % 8))
.endm

  .text
  .globl main
main:
  la s0, dc_lines

  .irp set, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  PASS_DWORD \set
  .endr
  .irp set, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  PASS_WORD \set
  .endr
  .irp set, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  PASS_BYTE \set
  .endr
  PASS

  .section .noinit, "aw", @nobits
  .balign WAY_STRIDE
dc_lines:
  .zero (MAX_LINES + 1) * WAY_STRIDE
