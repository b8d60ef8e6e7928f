// tb-args: +mem_slow_lo=8c000000 +mem_slow_hi=8c400000 +mem_slow_latency=300
/*
 * Store-to-load forwarding while the load queue is near full or full. Each
 * round starts with a load that misses into a slow range and so holds the
 * ROB head, then 36 to 47 loads of warm lines, then four cases of one or
 * two stores and a load of the same 16 bytes. Every case reads bytes of
 * its own two dwords, so the load takes all, some or none of its bytes
 * from the stores and the rest from the cache. The cases cover every store
 * and load size for full, partial and no overlap, two stores merged with
 * cache bytes, and a narrow store over a wide one. Each runs with the store
 * data ready, behind three divides, and behind the head load, so the load
 * waits for the data while the queue is full.
 * Expected values are worked out by the assembler from the initial data.
 */
#include "dgf_test.h"

#define BLOCKER     0x8c000000
#define WARM_BYTES  512
#define DIVIDEND    (0x3b9aca07 * 91)
#define DIVISOR     91

#define INIT(n)     ((0x0706050403020100 + (n) * 0x1010101010101010) ^ ((n) << 52))
#define VALUE(n)    (0x9e3779b97f4a7c15 * ((n) + 3))
#define SECOND(n)   (VALUE(n) ^ 0xc3a55a3c96e1781e)

/* byte lane mask, shifted twice so that eight bytes wrap to all ones */
#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

/* case code: store size, load size, kind, late data, signed load */
#define KIND_FULL      0
#define KIND_PARTIAL   1
#define KIND_NONE      2
#define KIND_TWO       3
#define KIND_OVER      4
#define CODE(store, load, kind, late) ((store) | ((load) << 4) | ((kind) << 8) | ((late) << 12))

.macro STORE size, value, offset
  .if \size == 1
  sb \value, \offset(s0)
  .elseif \size == 2
  sh \value, \offset(s0)
  .elseif \size == 4
  sw \value, \offset(s0)
  .else
  sd \value, \offset(s0)
  .endif
.endm

.macro LOAD size, sign, result, offset
  .if \size == 1
  .if \sign
  lb \result, \offset(s0)
  .else
  lbu \result, \offset(s0)
  .endif
  .elseif \size == 2
  .if \sign
  lh \result, \offset(s0)
  .else
  lhu \result, \offset(s0)
  .endif
  .elseif \size == 4
  .if \sign
  lw \result, \offset(s0)
  .else
  lwu \result, \offset(s0)
  .endif
  .else
  ld \result, \offset(s0)
  .endif
.endm

/* offsets, expected value and sign of one case */
.macro LAYOUT code, index
  .set store_size, (\code) & 15
  .set load_size, ((\code) >> 4) & 15
  .set kind, ((\code) >> 8) & 15
  .set late, ((\code) >> 12) & 3
  .set sign, (load_size < 8) & (\index & 1)
  .set low, INIT(2 * (\index))
  .set high, INIT(2 * (\index) + 1)

  .if kind == KIND_FULL
  .set store_at, store_size * (((\index) * 5) % (8 / store_size))
  .set load_at, store_at + load_size * (((\index) * 3) % (store_size / load_size))
  .set low, MERGE(low, VALUE(\index), store_size, store_at)
  .elseif kind == KIND_PARTIAL
  .set load_at, load_size * (((\index) * 5) % (8 / load_size))
  .set store_at, load_at + store_size * (((\index) * 3) % (load_size / store_size))
  .set low, MERGE(low, VALUE(\index), store_size, store_at)
  .elseif kind == KIND_NONE
  .set store_at, store_size * (((\index) * 5) % (8 / store_size))
  .set wider, store_size
  .if load_size > store_size
  .set wider, load_size
  .endif
  .if wider == 8
  .set load_at, 8 + load_size * (((\index) * 3) % (8 / load_size))
  .else
  .set load_at, ((store_at & ~(wider - 1)) ^ wider) + load_size * (((\index) * 3) % (wider / load_size))
  .endif
  .set low, MERGE(low, VALUE(\index), store_size, store_at)
  .elseif kind == KIND_TWO
  .set load_at, load_size * (((\index) * 5) % (8 / load_size))
  .set store_at, load_at + 2 * store_size * (((\index) * 3) % (load_size / (2 * store_size)))
  .set low, MERGE(low, VALUE(\index), store_size, store_at)
  .set low, MERGE(low, SECOND(\index), store_size, store_at + store_size)
  .else
  .set store_at, store_size * (((\index) * 5) % (8 / store_size))
  .set load_at, store_at & ~(load_size - 1)
  .set low, MERGE(VALUE(\index), SECOND(\index), store_size, store_at)
  .endif

  .if load_at >= 8
  .set expected, (high >> (8 * (load_at - 8))) & LANES(load_size, 0)
  .else
  .set expected, (low >> (8 * load_at)) & LANES(load_size, 0)
  .endif
  .if sign
  .set expected, (expected ^ (1 << (8 * load_size - 1))) - (1 << (8 * load_size - 1))
  .endif
.endm

.macro CASE_VALUES code, index, first, second
  li \first, VALUE(\index)
  li \second, SECOND(\index)
.endm

.macro CASE_BODY code, index, slot, first, second, result
  LAYOUT \code, \index
  .set base, 16 * \slot
  .if late & 1
  add \first, \first, t5
  sub \first, \first, t5
  .endif
  .if (late & 2) && ((kind == KIND_TWO) || (kind == KIND_OVER))
  add \second, \second, s7
  sub \second, \second, s7
  .elseif late & 2
  add \first, \first, s7
  sub \first, \first, s7
  .endif

  .if kind == KIND_TWO
  STORE store_size, \first, (base + store_at)
  STORE store_size, \second, (base + store_at + store_size)
  .elseif kind == KIND_OVER
  sd \first, base(s0)
  STORE store_size, \second, (base + store_at)
  .else
  STORE store_size, \first, (base + store_at)
  .endif
  LOAD load_size, sign, \result, (base + load_at)
.endm

.macro CASE_CHECK code, index, result
  LAYOUT \code, \index
  CHECK (\index + 1)
  EXPECT \result, expected
.endm

/* head load that misses, then warm loads to fill the load queue */
.macro BLOCK round, fill
  li s2, BLOCKER + (((\round) * 37) % 64) * 64 + (\round) * 0x3000
  ld s7, 0(s2)
  divu t5, s4, s5
  divu t5, t5, s5
  divu t5, s4, t5
  .set warm_at, 0
  .rept \fill
  ld a7, warm_at(s1)
  .set warm_at, (warm_at + 24) % WARM_BYTES
  .endr
.endm

  .set case_count, 0
  .set round_count, 0

.macro ROUND
  .set first_case, round_count * 4
  la s0, area + round_count * 64
  CASE_VALUES case0, (first_case + 0), a0, a4
  CASE_VALUES case1, (first_case + 1), a1, a5
  CASE_VALUES case2, (first_case + 2), a2, a6
  CASE_VALUES case3, (first_case + 3), a3, s8

  BLOCK round_count, (36 + (round_count * 5) % 12)
  CASE_BODY case0, (first_case + 0), 0, a0, a4, t0
  CASE_BODY case1, (first_case + 1), 1, a1, a5, t1
  CASE_BODY case2, (first_case + 2), 2, a2, a6, t2
  CASE_BODY case3, (first_case + 3), 3, a3, s8, t3

  CASE_CHECK case0, (first_case + 0), t0
  CASE_CHECK case1, (first_case + 1), t1
  CASE_CHECK case2, (first_case + 2), t2
  CASE_CHECK case3, (first_case + 3), t3
  .set round_count, round_count + 1
.endm

/* four cases make a round */
.macro ADD_CASE code
  .set slot, case_count % 4
  .if slot == 0
  .set case0, \code
  .elseif slot == 1
  .set case1, \code
  .elseif slot == 2
  .set case2, \code
  .else
  .set case3, \code
  ROUND
  .endif
  .set case_count, case_count + 1
.endm

.macro ADD_LATE code
  ADD_CASE (\code)
  ADD_CASE ((\code) | (1 << 12))
  ADD_CASE ((\code) | (2 << 12))
.endm

  .text
  .globl main
main:
  la s1, warm
  li s4, DIVIDEND
  li s5, DIVISOR

  /* warm lines and case lines in the cache */
  CHECK 1000
  la t0, area
  la t1, area_end
1:
  ld zero, 0(t0)
  addi t0, t0, 64
  bltu t0, t1, 1b
  li t0, 0
2:
  add t1, s1, t0
  ld zero, 0(t1)
  addi t0, t0, 64
  li t1, WARM_BYTES
  bltu t0, t1, 2b
  fence

  /* full overlap */
  .irp pair, 0x11, 0x12, 0x22, 0x14, 0x24, 0x44, 0x18, 0x28, 0x48, 0x88
  ADD_LATE CODE((\pair & 15), (\pair >> 4), KIND_FULL, 0)
  .endr

  /* partial overlap, the rest from the cache */
  .irp pair, 0x21, 0x41, 0x81, 0x42, 0x82, 0x84
  ADD_LATE CODE((\pair & 15), (\pair >> 4), KIND_PARTIAL, 0)
  .endr

  /* no overlap, in the same dword or the next one */
  .irp store, 1, 2, 4, 8
  .irp load, 1, 2, 4, 8
  ADD_LATE CODE(\store, \load, KIND_NONE, 0)
  .endr
  .endr

  /* two stores and the cache */
  .irp pair, 0x21, 0x41, 0x81, 0x42, 0x82, 0x84
  ADD_LATE CODE((\pair & 15), (\pair >> 4), KIND_TWO, 0)
  .endr

  /* a narrow store over a dword store */
  .irp pair, 0x11, 0x81, 0x22, 0x82, 0x44, 0x84, 0x41
  ADD_LATE CODE((\pair & 15), (\pair >> 4), KIND_OVER, 0)
  .endr

  /* fill the last round with full dword cases */
  .rept (4 - case_count % 4) % 4
  ADD_CASE CODE(8, 8, KIND_FULL, 1)
  .endr

  /* the array holds the last stores once the queue has drained */
  CHECK 1001
  fence
  la t0, area
  ld t1, 0(t0)
  EXPECT t1, MERGE(INIT(0), VALUE(0), 1, 0)
  PASS

  .data
  .balign 64
area:
  .set n, 0
  .rept 2 * 4 * 40
  .dword INIT(n)
  .set n, n + 1
  .endr
area_end:
  .balign 64
warm:
  .set n, 0
  .rept WARM_BYTES / 8
  .dword INIT(n) ^ 0x5555
  .set n, n + 1
  .endr
