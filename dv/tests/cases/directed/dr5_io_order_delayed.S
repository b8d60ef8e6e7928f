// tb-args: +mem_slow_lo=10001000 +mem_slow_hi=10002000 +mem_slow_latency=200
/*
 * AXI does not order a read behind a write, so an uncached read may be
 * issued only when every older uncached write has its response. With each
 * access to the ordering-checking device 200 cycles slower than usual, a
 * load right behind a store to the same register would otherwise reach
 * the device first and return the old value. The memory model also fails
 * any uncached read issued while a write is open.
 *
 * A write takes effect in the device only when its response is presented,
 * so every check below reads back what the program stored. The device is
 * plain memory on the instruction set simulator, where the program runs as
 * well.
 */
#include "dgf_test.h"

#define REGISTERS   16

/* byte lane mask, shifted twice so that eight bytes wrap to all ones */
#define LANES(size, byte) ((((1 << (4 * (size))) << (4 * (size))) - 1) << (8 * (byte)))

/* dword after storing the low size bytes of value at byte over old */
#define MERGE(old, value, size, byte) (((old) & ~LANES(size, byte)) | (((value) << (8 * (byte))) & LANES(size, byte)))

  .text
  .globl main
main:
  li s0, DGF_ORDER_BASE
  la s1, shadow

  /* store and load back at once, one register after another */
  CHECK 1
  li s2, 0
  li s3, 0x0123456789abcdef
  mv a0, s0
1:
  xor t0, s3, s2
  sd t0, 0(a0)
  ld t1, 0(a0)
  bne t0, t1, dgf_fail
  addi a0, a0, 8
  addi s2, s2, 1
  li t2, REGISTERS
  bltu s2, t2, 1b

  /* every register again, read in reverse order */
  CHECK 2
  li s2, REGISTERS
2:
  addi s2, s2, -1
  slli t2, s2, 3
  add a0, s0, t2
  ld t1, 0(a0)
  xor t0, s3, s2
  bne t0, t1, dgf_fail
  bnez s2, 2b

  /* each size into one register, read back whole and by the same size */
  CHECK 3
  li t0, 0x1122334455667788
  sd t0, 128(s0)
  li t0, 0xa5
  sb t0, 131(s0)
  lbu t1, 131(s0)
  EXPECT t1, 0xa5
  ld t1, 128(s0)
  EXPECT t1, MERGE(0x1122334455667788, 0xa5, 1, 3)
  CHECK 4
  li t0, 0xbeef
  sh t0, 134(s0)
  lh t1, 134(s0)
  EXPECT t1, -0x4111
  li t0, 0xc001d00d
  sw t0, 128(s0)
  lwu t1, 128(s0)
  EXPECT t1, 0xc001d00d
  ld t1, 128(s0)
  EXPECT t1, MERGE(MERGE(MERGE(0x1122334455667788, 0xa5, 1, 3), 0xbeef, 2, 6), 0xc001d00d, 4, 0)

  /* two stores to one register, the load sees the second */
  CHECK 5
  li t0, 0x55
  sd t0, 136(s0)
  li t0, 0x66
  sd t0, 136(s0)
  ld t1, 136(s0)
  EXPECT t1, 0x66

  /* device and cached stores mixed, loads in the other order */
  CHECK 6
  li s2, 0
3:
  addi t0, s2, 0x700
  sd t0, 0(s1)
  sd t0, 144(s0)
  addi t0, t0, 1
  sd t0, 152(s0)
  sd t0, 8(s1)
  ld t1, 152(s0)
  ld t2, 144(s0)
  ld t3, 8(s1)
  ld t4, 0(s1)
  bne t1, t3, dgf_fail
  bne t2, t4, dgf_fail
  addi t1, t1, -1
  bne t1, t2, dgf_fail
  addi s2, s2, 1
  li t0, 16
  bltu s2, t0, 3b
  PASS

  .data
  .balign 64
shadow:
  .zero 16
