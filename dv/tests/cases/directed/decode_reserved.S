/*
 * Reserved fields of LR and FENCE. LR with a nonzero rs2 field is an
 * illegal instruction. FENCE and FENCE.I ignore rs1 and rd, and a FENCE
 * with a reserved fm value, or an fm of TSO with other predecessor and
 * successor sets, acts as an ordinary fence.
 */
#include "dgf_test.h"

  .text
  .globl main
main:
  la s0, word
  li t0, 0x1234
  sd t0, 0(s0)

  /* lr.w a0, (s0) with rs2 = x1 */
  CHECK 1
  li a0, 0x55
  EXPECT_TRAP 1f
2:
  .word 0x1014252f
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  EXPECT a0, 0x55

  /* lr.d a0, (s0) with rs2 = x31 */
  CHECK 2
  EXPECT_TRAP 1f
2:
  .word 0x11f4352f
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  EXPECT a0, 0x55

  /* lr.d with rs2 = x0 still loads, and its sc succeeds */
  CHECK 3
  lr.d a0, (s0)
  EXPECT a0, 0x1234
  li t0, 0x5678
  sc.d t1, t0, (s0)
  EXPECT t1, 0
  ld a0, 0(s0)
  EXPECT a0, 0x5678

  /* fence iorw, iorw with rs1 = x5 and rd = x6; rd keeps its value */
  CHECK 4
  li t1, 0x66
  sd t1, 8(s0)
  .word 0x0ff2830f
  ld a1, 8(s0)
  EXPECT a1, 0x66
  EXPECT t1, 0x66

  /* reserved fm = 0001 */
  CHECK 5
  sd zero, 8(s0)
  .word 0x1ff0000f
  ld a1, 8(s0)
  EXPECT a1, 0

  /* fm = 1000 with pred = rw and succ = r is not fence.tso */
  CHECK 6
  li t1, 7
  sd t1, 8(s0)
  .word 0x8320000f
  ld a1, 8(s0)
  EXPECT a1, 7

  /* fence.i with imm = 0x123, rs1 = x5 and rd = x7; rd keeps its value */
  CHECK 7
  li t2, 0x77
  .word 0x1232938f
  EXPECT t2, 0x77

  /* the two illegal lr encodings trapped once each */
  CHECK 8
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  EXPECT t0, 2
  PASS

  .data
  .balign 64
word:
  .dword 0, 0
