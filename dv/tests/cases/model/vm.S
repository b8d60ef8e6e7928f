#include "model_test.h"

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_A 0x40
#define PTE_D 0x80

  TEST_START

  # root[2]: identity gigapage over main memory
  la s0, root
  li a0, (0x80000000 >> 12) << 10 | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd a0, 16(s0)
  # root[1] -> level1 -> level0 for 0x40000000
  la a1, level1
  srli a1, a1, 12
  slli a1, a1, 10
  ori a1, a1, PTE_V
  sd a1, 8(s0)
  la s1, level1
  la a1, level0
  srli a1, a1, 12
  slli a1, a1, 10
  ori a1, a1, PTE_V
  sd a1, 0(s1)
  la s2, level0
  # 0x40000000: read/write, a and d clear
  la a1, page0
  srli a1, a1, 12
  slli a1, a1, 10
  ori a2, a1, PTE_V | PTE_R | PTE_W
  sd a2, 0(s2)
  # 0x40001000: w without r is reserved
  ori a2, a1, PTE_V | PTE_W
  sd a2, 8(s2)
  # 0x40002000: not valid
  sd zero, 16(s2)
  # 0x40003000: user page, accessed
  ori a2, a1, PTE_V | PTE_R | PTE_U | PTE_A
  sd a2, 24(s2)
  # 0x40004000: execute only
  ori a2, a1, PTE_V | PTE_X | PTE_A
  sd a2, 32(s2)
  # sv48 root[0] points at the sv39 root
  la a1, root
  srli a1, a1, 12
  slli a1, a1, 10
  ori a1, a1, PTE_V
  la a2, root48
  sd a1, 0(a2)

  # sv39
  la a0, root
  srli a0, a0, 12
  li a1, 8
  slli a1, a1, 60
  or a0, a0, a1
  csrw satp, a0
  sfence.vma
  RUN_IN_MODE(1, vm_s)
  ld a0, 0(s2)
  ld a0, 8(s2)
  ld a0, 24(s2)

  # sv48, with a and d cleared again
  la a1, page0
  srli a1, a1, 12
  slli a1, a1, 10
  ori a2, a1, PTE_V | PTE_R | PTE_W
  sd a2, 0(s2)
  la a0, root48
  srli a0, a0, 12
  li a1, 9
  slli a1, a1, 60
  or a0, a0, a1
  csrw satp, a0
  sfence.vma
  RUN_IN_MODE(1, vm_s)
  ld a0, 0(s2)

  # mprv: m-mode loads through s translation
  li a0, 0x40000000
  li a1, (1 << 17) | (1 << 11)
  csrs mstatus, a1
  ld a2, 0(a0)
  li a3, 0x40002000
  ld a2, 0(a3)
  csrc mstatus, a1
  csrw satp, zero
  sfence.vma

  TEST_PASS

vm_s:
  li s3, 0x40000000
  ld a0, 0(s3)
  sd a0, 8(s3)
  li a4, 0x40001000
  ld a0, 0(a4)
  li a4, 0x40002000
  sd a0, 0(a4)
  li a4, 0x40003000
  ld a0, 0(a4)
  li a1, 1 << 18
  csrs sstatus, a1
  ld a0, 0(a4)
  sd a0, 0(a4)
  csrc sstatus, a1
  li a4, 0x40004000
  ld a0, 0(a4)
  li a1, 1 << 19
  csrs sstatus, a1
  ld a0, 0(a4)
  csrc sstatus, a1
  li a4, 0x40002000
  jalr ra, 0(a4)
  li a4, 0x8000000000000000
  ld a0, 0(a4)
  li a4, 0x0000008000000000
  ld a0, 0(a4)
  jalr ra, 0(a4)
  lr.d a0, (s3)
  sc.d a1, a0, (s3)
  amoadd.d a1, a0, (s3)
  ecall

  TEST_HANDLERS

  .data
  .balign 4096
root:
  .zero 4096
level1:
  .zero 4096
level0:
  .zero 4096
root48:
  .zero 4096
page0:
  .dword 0x1122334455667788
  .zero 4088
