// tb-args: +axi_error_permille=1000 +axi_error_lo=80010000 +axi_error_hi=80010040 +axi_error_limit=1 +axi_error_writes=0
/*
 * Runs on the core testbench only, because Spike has no bus errors.
 *
 * The first fill of one line is answered with an error on every beat,
 * while its beats are forwarded from the L2's fill buffer. The load that
 * needed it, and a second load that joined it, must take one precise
 * access fault and install nothing in either cache. The memory model
 * answers the failed beats with noise, so a line kept from that fill
 * would show. The next loads of the line fetch it again and must see the
 * program's data. The line must sit where the first line of this file
 * puts the error range.
 */
#include "dgf_test.h"

#define ERROR_LINE 0x80010000
#define VALUE(n)   (0x0123456789abcdef + (n) * 0x1111111111111111)

  .text
  .globl main
main:
  CHECK 1
  la s1, error_line
  li t0, ERROR_LINE
  bne s1, t0, dgf_fail

  /* the failed fill */
  CHECK 2
  EXPECT_TRAP 1f
2:
  ld a1, 8(s1)
  ld a2, 48(s1)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  addi t1, s1, 8
  bne t0, t1, dgf_fail

  /* the line again, every doubleword */
  CHECK 3
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7
  ld t0, (\n * 8)(s1)
  li t1, VALUE(\n)
  bne t0, t1, dgf_fail
  .endr
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  EXPECT t0, 1
  PASS

  .section .rodata
  .balign 0x10000
error_line:
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7
  .dword VALUE(\n)
  .endr
  .balign 0x1000
