/*
 * The drain writes a partial word as a read-modify-write of the whole word.
 * A second store to the word that drains while the first is still writing
 * must take the word from the first drain, or the first store's bytes are
 * lost in the array although the store queue still forwards them.
 *
 * Each step writes a known word and fences, then stores two parts of it.
 * The second store's data waits on a chain of 0 to 24 dependent adds or on
 * a divide of swept operand lengths, so that it commits in every cycle from
 * back to back with the first store (merged) to well after the first
 * store's write. The word is loaded at once and again after a fence, when
 * it can only come from the array.
 */
#include "dgf_test.h"

/* byte lane mask, shifted twice so that eight bytes wrap to all ones */
#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))

/* dword after storing the low size bytes of value at byte over old */
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

/* kind of delay on the second store's data */
#define CHAIN       0
#define DIVIDE      1

/* store the low size bytes of reg at byte of a0 */
.macro STORE size, byte, reg
  .if \size == 8
  sd \reg, \byte(a0)
  .elseif \size == 4
  sw \reg, \byte(a0)
  .elseif \size == 2
  sh \reg, \byte(a0)
  .else
  sb \reg, \byte(a0)
  .endif
.endm

/*
 * Store first_size bytes at first_byte, then second_size bytes at
 * second_byte whose data waits for count adds (CHAIN) or for the quotient
 * of dividend and divisor (DIVIDE).
 */
.macro STEP number, word, first_size, first_byte, second_size, second_byte, kind, count, dividend=1, divisor=1
  .set old, (0x0706050403020100 ^ (\number * 0x1010101010101010)) + \number
  .set first, 0xa1b2c3d4e5f60718 ^ (\number << 16)
  .if \kind == CHAIN
  .set second, 0x5f4e3d2c1b0a9988 + (\number << 24)
  .else
  .set second, (\dividend) / (\divisor)
  .endif
  .set expected, MERGE(MERGE(old, first, \first_size, \first_byte), second, \second_size, \second_byte)

  CHECK \number
  addi a0, s0, (\word * 8)
  li t0, old
  sd t0, 0(a0)
  fence
  li a1, first
  .if \kind == CHAIN
  li a2, (second - \count)
  .else
  li t1, \dividend
  li t2, \divisor
  .endif
  STORE \first_size, \first_byte, a1
  .if \kind == CHAIN
  .rept \count
  addi a2, a2, 1
  .endr
  .else
  divu a2, t1, t2
  .endif
  STORE \second_size, \second_byte, a2

  ld a3, 0(a0)
  fence
  ld a4, 0(a0)
  li t6, expected
  bne a3, t6, dgf_fail
  bne a4, t6, dgf_fail
.endm

/* one pair of stores with every chain length */
.macro CHAIN_SWEEP base, word, first_size, first_byte, second_size, second_byte
  .irp count, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24
  STEP (\base + \count), \word, \first_size, \first_byte, \second_size, \second_byte, CHAIN, \count
  .endr
.endm

  .text
  .globl main
main:
  la s0, words

  /* byte 0 then byte 1 */
  CHAIN_SWEEP 1, 0, 1, 0, 1, 1
  /* low word then high word */
  CHAIN_SWEEP 31, 1, 4, 0, 4, 4
  /* a halfword, then a byte inside it */
  CHAIN_SWEEP 61, 2, 2, 2, 1, 3
  /* byte 7 then byte 0, in another word of the same line */
  CHAIN_SWEEP 91, 7, 1, 7, 1, 0

  /* byte 0 then byte 1 behind divides of growing length */
  STEP 121, 0, 1, 0, 1, 1, DIVIDE, 0, 0x5a, 1
  STEP 122, 0, 1, 0, 1, 1, DIVIDE, 0, 0x3c7, 3
  STEP 123, 0, 1, 0, 1, 1, DIVIDE, 0, 0x12345, 0x101
  STEP 124, 0, 1, 0, 1, 1, DIVIDE, 0, 0x123456789, 0x10001
  STEP 125, 0, 1, 0, 1, 1, DIVIDE, 0, 0x123456789abcd, 0x3
  STEP 126, 0, 1, 0, 1, 1, DIVIDE, 0, 0x123456789abcdef, 0x7
  STEP 127, 0, 1, 0, 1, 1, DIVIDE, 0, 0x7fffffffffffffff, 0x1
  STEP 128, 0, 1, 0, 1, 1, DIVIDE, 0, 0x7edcba9876543210, 0xfedcba98
  STEP 129, 0, 1, 0, 1, 1, DIVIDE, 0, 0x7edcba9876543210, 0x3fffffffffff
  STEP 130, 0, 1, 0, 1, 1, DIVIDE, 0, 0x0000000000000fff, 0x10
  STEP 131, 0, 1, 0, 1, 1, DIVIDE, 0, 0x6000000000000001, 0x5
  STEP 132, 0, 1, 0, 1, 1, DIVIDE, 0, 0x1, 0x7fffffffffffffff

  /* the divide on the first store instead */
  CHECK 140
  addi a0, s0, 16
  li t0, -1
  sd t0, 0(a0)
  fence
  li t1, 0x7edcba9876543210
  li t2, 0x1234567
  divu a1, t1, t2
  li a2, 0x42
  sb a1, 0(a0)
  sb a2, 1(a0)
  ld a3, 0(a0)
  fence
  ld a4, 0(a0)
  EXPECT a3, MERGE(MERGE(-1, 0x7edcba9876543210 / 0x1234567, 1, 0), 0x42, 1, 1)
  EXPECT a4, MERGE(MERGE(-1, 0x7edcba9876543210 / 0x1234567, 1, 0), 0x42, 1, 1)
  PASS

  .data
  .balign 64
words:
  .zero 64
