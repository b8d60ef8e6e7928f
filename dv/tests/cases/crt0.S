#include "dgf_test.h"

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  /* integer registers start at zero */
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0

  /* trap vectors */
  la t0, dgf_trap_entry
  csrw mtvec, t0
  la t0, dgf_strap_entry
  csrw stvec, t0
  la t0, dgf_trap_area
  csrw mscratch, t0
  csrw sscratch, t0

  /* S and U-mode need a PMP entry to reach anything */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  csrw satp, zero
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero

  /* floating point on, registers cleared */
  li t0, MSTATUS_FS
  csrc mstatus, t0
  li t0, (MSTATUS_FS & (MSTATUS_FS >> 1))
  csrs mstatus, t0
  csrw fcsr, zero
  fmv.d.x f0, zero
  fmv.d.x f1, zero
  fmv.d.x f2, zero
  fmv.d.x f3, zero
  fmv.d.x f4, zero
  fmv.d.x f5, zero
  fmv.d.x f6, zero
  fmv.d.x f7, zero
  fmv.d.x f8, zero
  fmv.d.x f9, zero
  fmv.d.x f10, zero
  fmv.d.x f11, zero
  fmv.d.x f12, zero
  fmv.d.x f13, zero
  fmv.d.x f14, zero
  fmv.d.x f15, zero
  fmv.d.x f16, zero
  fmv.d.x f17, zero
  fmv.d.x f18, zero
  fmv.d.x f19, zero
  fmv.d.x f20, zero
  fmv.d.x f21, zero
  fmv.d.x f22, zero
  fmv.d.x f23, zero
  fmv.d.x f24, zero
  fmv.d.x f25, zero
  fmv.d.x f26, zero
  fmv.d.x f27, zero
  fmv.d.x f28, zero
  fmv.d.x f29, zero
  fmv.d.x f30, zero
  fmv.d.x f31, zero

  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top

  /* clear bss */
  la t0, __bss_start
  la t1, __bss_end
  bgeu t0, t1, 2f
1:
  sd zero, 0(t0)
  addi t0, t0, 8
  bltu t0, t1, 1b
2:

  call main
  j dgf_exit

/* a0 holds zero for pass or the failure code */
  .text
  .globl dgf_exit
dgf_exit:
  li t0, 1
  beqz a0, 1f
  slli t0, a0, 1
  ori t0, t0, 1
1:
  la t1, tohost
  sd t0, 0(t1)
2:
  j 2b

/* TESTNUM holds the failing check; zero becomes 0x3ff */
  .globl dgf_fail
dgf_fail:
  mv a0, s11
  bnez a0, dgf_exit
  li a0, 0x3ff
  j dgf_exit

/*
 * An expected trap records its CSRs and returns to the resume address in
 * M-mode with interrupts disabled. Anything else ends the test with
 * DGF_FAIL_TRAP plus the cause.
 */
  .align 2
  .globl dgf_trap_entry
dgf_trap_entry:
  csrrw t0, mscratch, t0
  sd t1, DGF_TRAP_SAVE0(t0)
  sd t2, DGF_TRAP_SAVE1(t0)
  ld t1, DGF_TRAP_ESCALATE(t0)
  bnez t1, .Lescalated

  csrr t1, mcause
  sd t1, DGF_TRAP_MCAUSE(t0)
  csrr t1, mepc
  sd t1, DGF_TRAP_MEPC(t0)
  csrr t1, mtval
  sd t1, DGF_TRAP_MTVAL(t0)
  csrr t1, mstatus
  sd t1, DGF_TRAP_MSTATUS(t0)
  ld t1, DGF_TRAP_MCOUNT(t0)
  addi t1, t1, 1
  sd t1, DGF_TRAP_MCOUNT(t0)
  ld t1, DGF_TRAP_RESUME(t0)
  beqz t1, .Lunexpected
  sd zero, DGF_TRAP_RESUME(t0)

.Lresume:
  csrw mepc, t1
  li t1, MSTATUS_MPP
  csrs mstatus, t1
  li t1, MSTATUS_MPIE
  csrc mstatus, t1
  ld t1, DGF_TRAP_SAVE0(t0)
  ld t2, DGF_TRAP_SAVE1(t0)
  csrrw t0, mscratch, t0
  mret

  /* the S-mode vector handed over through ecall */
.Lescalated:
  sd zero, DGF_TRAP_ESCALATE(t0)
  li t2, 1
  bne t1, t2, .Lsupervisor_fail
  ld t1, DGF_TRAP_RESUME(t0)
  sd zero, DGF_TRAP_RESUME(t0)
  j .Lresume

.Lsupervisor_fail:
  ld a0, DGF_TRAP_SFAIL(t0)
  j dgf_exit

.Lunexpected:
  csrr t1, mcause
  andi a0, t1, 0xff
  bgez t1, 1f
  ori a0, a0, DGF_FAIL_IRQ
1:
  ori a0, a0, DGF_FAIL_TRAP
  j dgf_exit

/*
 * A trap delegated to S-mode is recorded, then handed to the M-mode vector
 * by ecall, which resumes in M-mode. ecall from S must stay undelegated.
 */
  .align 2
  .globl dgf_strap_entry
dgf_strap_entry:
  csrrw t0, sscratch, t0
  sd t1, DGF_TRAP_SSAVE0(t0)
  sd t2, DGF_TRAP_SSAVE1(t0)
  csrr t1, scause
  sd t1, DGF_TRAP_SCAUSE(t0)
  csrr t1, sepc
  sd t1, DGF_TRAP_SEPC(t0)
  csrr t1, stval
  sd t1, DGF_TRAP_STVAL(t0)
  csrr t1, sstatus
  sd t1, DGF_TRAP_SSTATUS(t0)
  ld t1, DGF_TRAP_SCOUNT(t0)
  addi t1, t1, 1
  sd t1, DGF_TRAP_SCOUNT(t0)

  li t2, 1
  ld t1, DGF_TRAP_RESUME(t0)
  bnez t1, 1f
  csrr t1, scause
  andi t2, t1, 0xff
  bgez t1, 2f
  ori t2, t2, DGF_FAIL_IRQ
2:
  ori t1, t2, DGF_FAIL_S_TRAP
  sd t1, DGF_TRAP_SFAIL(t0)
  li t2, 2
1:
  sd t2, DGF_TRAP_ESCALATE(t0)
  ld t1, DGF_TRAP_SSAVE0(t0)
  ld t2, DGF_TRAP_SSAVE1(t0)
  csrrw t0, sscratch, t0
  ecall

  .section .data.trap, "aw", @progbits
  .align 6
  .globl dgf_trap_area
dgf_trap_area:
  .zero DGF_TRAP_SIZE
