#include "dgf_test.h"

#define INHIBIT_CY 0x1
#define INHIBIT_IR 0x4

  .text
  .globl main
main:
  /* both counters inhibited hold the written values */
  CHECK 1
  csrwi mcountinhibit, INHIBIT_CY | INHIBIT_IR
  li a0, 0x123456789
  li a1, 0x987654321
  csrw minstret, a0
  csrw mcycle, a1
  li t0, 20
1:
  addi t0, t0, -1
  bnez t0, 1b
  csrr a2, minstret
  csrr a3, mcycle
  bne a2, a0, dgf_fail
  bne a3, a1, dgf_fail

  /* a write of minstret is not counted, the instructions after it are */
  CHECK 2
  csrwi mcountinhibit, 0
  li a0, 1000
  csrw minstret, a0
  addi a1, a1, 1
  addi a2, a2, 1
  addi a3, a3, 1
  csrr a4, minstret
  addi a0, a0, 3
  bne a4, a0, dgf_fail

  /* each fusable pair retires as two instructions */
  CHECK 3
  csrw minstret, zero
  lui a0, 0x12345
  addi a0, a0, 0x678
  slli a1, a0, 2
  add a1, a1, a2
  slt a2, a0, a1
  bnez a2, 2f
2:
  auipc a3, 0
  jalr a3, 8(a3)
  csrr a4, minstret
  EXPECT a4, 8

  /* minstret stops while inhibited and resumes after */
  CHECK 4
  li a0, 50
  csrw minstret, a0
  csrsi mcountinhibit, INHIBIT_IR
  addi a1, a1, 1
  addi a2, a2, 1
  csrci mcountinhibit, INHIBIT_IR
  addi a3, a3, 1
  csrr a4, minstret
  EXPECT a4, 52

  /* mcycle moves across a loop, and the user view agrees */
  CHECK 5
  csrr a0, mcycle
  li t0, 50
3:
  addi t0, t0, -1
  bnez t0, 3b
  csrr a1, mcycle
  bgeu a0, a1, dgf_fail
  csrsi mcountinhibit, INHIBIT_CY
  csrr a0, mcycle
  csrr a1, cycle
  bne a0, a1, dgf_fail
  csrr a2, minstret
  csrr a3, instret
  addi a2, a2, 1
  bne a2, a3, dgf_fail
  csrci mcountinhibit, INHIBIT_CY
  PASS
