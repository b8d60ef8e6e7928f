#ifndef MODEL_TEST_H
#define MODEL_TEST_H

/* t2..t6 and s11 belong to the trap handlers */

#define MSTATUS_FS_INITIAL (1 << 13)
#define MENVCFG_ADUE_BIT 61

#define TEST_START                      \
  .section .text.init;                  \
  .globl _start;                        \
  _start:                               \
  la t0, trap_m;                        \
  csrw mtvec, t0;                       \
  la t0, trap_s;                        \
  csrw stvec, t0;                       \
  li t0, MSTATUS_FS_INITIAL;            \
  csrs mstatus, t0;                     \
  li t0, 1;                             \
  slli t0, t0, MENVCFG_ADUE_BIT;        \
  csrw menvcfg, t0;                     \
  li t0, -1;                            \
  csrw pmpaddr0, t0;                    \
  li t0, 0x1f;                          \
  csrw pmpcfg0, t0;                     \
  li t0, -1;                            \
  csrw mcounteren, t0;                  \
  csrw scounteren, t0

#define TEST_PASS                       \
  li t0, 0x10000000;                    \
  li t1, 1;                             \
  sd t1, 0(t0);                         \
  1: j 1b

/* run the code at label in mode (0 user, 1 supervisor); it returns by ecall */
#define RUN_IN_MODE(mode, label)        \
  la s11, 9f;                           \
  li t0, 0x1800;                        \
  csrc mstatus, t0;                     \
  li t0, (mode) << 11;                  \
  csrs mstatus, t0;                     \
  la t0, label;                         \
  csrw mepc, t0;                        \
  mret;                                 \
  9:

/*
 * The handlers log cause, tval and epc by reading them into registers, then
 * skip the trapping instruction. A fetch fault returns to ra. An ecall from
 * U or S returns to M at the address in s11. Interrupts clear the software
 * pending bits and return.
 */
#define TEST_HANDLERS                   \
  .balign 4;                            \
  trap_m:                               \
  csrr t5, mcause;                      \
  csrr t6, mtval;                       \
  csrr t4, mepc;                        \
  bltz t5, 5f;                          \
  li t3, 8;                             \
  beq t5, t3, 3f;                       \
  li t3, 9;                             \
  beq t5, t3, 3f;                       \
  li t3, 1;                             \
  beq t5, t3, 4f;                       \
  li t3, 12;                            \
  beq t5, t3, 4f;                       \
  lhu t3, 0(t4);                        \
  andi t3, t3, 3;                       \
  li t2, 3;                             \
  bne t3, t2, 2f;                       \
  addi t4, t4, 2;                       \
  2: addi t4, t4, 2;                    \
  csrw mepc, t4;                        \
  mret;                                 \
  3: csrw mepc, s11;                    \
  li t3, 0x1800;                        \
  csrs mstatus, t3;                     \
  mret;                                 \
  4: csrw mepc, ra;                     \
  mret;                                 \
  5: li t3, 0x222;                      \
  csrc mip, t3;                         \
  mret;                                 \
  .balign 4;                            \
  trap_s:                               \
  csrr t5, scause;                      \
  csrr t6, stval;                       \
  csrr t4, sepc;                        \
  bltz t5, 7f;                          \
  li t3, 12;                            \
  beq t5, t3, 8f;                       \
  lhu t3, 0(t4);                        \
  andi t3, t3, 3;                       \
  li t2, 3;                             \
  bne t3, t2, 6f;                       \
  addi t4, t4, 2;                       \
  6: addi t4, t4, 2;                    \
  csrw sepc, t4;                        \
  sret;                                 \
  7: csrci sip, 2;                      \
  sret;                                 \
  8: csrw sepc, ra;                     \
  sret

#endif
