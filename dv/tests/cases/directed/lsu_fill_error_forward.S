// tb-args: +axi_error_permille=1000 +axi_error_lo=80010000 +axi_error_hi=80010080 +axi_error_limit=2 +axi_error_writes=0
/*
 * Runs on the core testbench only, because Spike has no bus errors.
 *
 * A load whose line fill fails, with forwarding loads issued beside it.
 * The first two fills of the error range fail, one for each of its two
 * lines, and nothing else may touch them before. In each case older loads
 * take their bytes from stores whose data comes from divides, so they wait
 * and replay while the fill is out, and younger stores and loads that
 * forward issue behind the failing load and are flushed by its fault. The
 * failing load must take one precise access fault, every older load must
 * return the store bytes, no younger store may land, and mbuserr must stay
 * clear, because the fault is tied to the load. The second case adds a
 * load of another cold line and a younger load that joins the failed fill.
 */
#include "dgf_test.h"

#define ERROR_LINES 0x80010000
#define VALUE(n)    (0x0123456789abcdef + (n) * 0x1111111111111111)
#define STORED(n)   (0x9e3779b97f4a7c15 * ((n) + 11))
#define DIVIDEND    (0x3b9aca07 * 61)
#define DIVISOR     61
#define CSR_MBUSERR 0x7c0

.macro LATE_DATA reg, late
  add \reg, \reg, \late
  sub \reg, \reg, \late
.endm

  .text
  .globl main
main:
  CHECK 1
  la s1, error_lines
  li t0, ERROR_LINES
  bne s1, t0, dgf_fail
  la s0, forward
  li s4, DIVIDEND
  li s5, DIVISOR
  ld zero, 0(s0)
  ld zero, 64(s0)
  fence

  /* first line, older loads waiting on store data */
  CHECK 2
  li a1, STORED(1)
  li a2, STORED(2)
  li a3, STORED(3)
  divu t3, s4, s5
  divu t4, t3, s5
  LATE_DATA a1, t3
  LATE_DATA a2, t4
  EXPECT_TRAP 1f
  sd a1, 0(s0)
  sw a2, 8(s0)
  sh a3, 12(s0)
  ld a4, 0(s0)
  ld a5, 8(s0)
  lb a6, 1(s0)
2:
  ld a7, 8(s1)
  sd a3, 16(s0)
  ld t1, 16(s0)
  lw t2, 20(s0)
  add t1, t1, a7
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  addi t1, s1, 8
  bne t0, t1, dgf_fail
  CHECK 3
  EXPECT a4, STORED(1)
  EXPECT a5, (VALUE(9) & 0xffff000000000000) | ((STORED(3) & 0xffff) << 32) | (STORED(2) & 0xffffffff)
  EXPECT a6, ((STORED(1) >> 8) & 0xff) - (((STORED(1) >> 15) & 1) << 8)
  ld t0, 16(s0)
  EXPECT t0, VALUE(10)

  /* second line, beside a miss, with a younger load on the failed fill */
  CHECK 4
  li a1, STORED(4)
  li a2, STORED(5)
  divu t3, s4, s5
  LATE_DATA a2, t3
  la s2, cold
  EXPECT_TRAP 3f
  sw a1, 64(s0)
  sb a2, 66(s0)
  ld s6, 0(s2)
  lwu a4, 64(s0)
  lhu a5, 66(s0)
  add s7, s6, a4
4:
  lw a7, 68(s1)
  sd a1, 72(s0)
  lw t1, 124(s1)
  ld t2, 72(s0)
  FAIL
3:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 4b
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  addi t1, s1, 68
  bne t0, t1, dgf_fail
  CHECK 5
  .set merged, (STORED(4) & 0xff00ffff) | ((STORED(5) & 0xff) << 16)
  EXPECT a4, merged
  EXPECT a5, (merged >> 16) & 0xffff
  EXPECT s6, VALUE(20)
  EXPECT s7, VALUE(20) + merged
  ld t0, 72(s0)
  EXPECT t0, VALUE(17)

  /* both lines fill again, and nothing was recorded */
  CHECK 6
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  ld t0, (\n * 8)(s1)
  li t1, VALUE(\n)
  bne t0, t1, dgf_fail
  .endr
  csrr t0, CSR_MBUSERR
  EXPECT t0, 0
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  EXPECT t0, 2
  PASS

  .data
  .balign 64
forward:
  .irp n, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  .dword VALUE(\n)
  .endr
  .balign 64
cold:
  .dword VALUE(20)

  .section .rodata
  .balign 0x10000
error_lines:
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .dword VALUE(\n)
  .endr
  .balign 0x1000
