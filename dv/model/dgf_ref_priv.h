#ifndef DGF_REF_PRIV_H
#define DGF_REF_PRIV_H

#include <stdint.h>
#include <stddef.h>

#include "dgf_ref.h"

/* memory map */
#define REF_MAIN_BASE_DEFAULT 0x80000000ull
#define REF_MAIN_SIZE_DEFAULT 0x10000000ull
#define REF_DEV_BASE 0x10000000ull
#define REF_DEV_SIZE 0x2000ull
#define REF_TOHOST 0x10000000ull
#define REF_MTIME_ADDR 0x10000020ull
#define REF_PA_LIMIT (1ull << 40)

/* privilege levels */
#define PRV_U 0
#define PRV_S 1
#define PRV_M 3

/* exception causes */
#define CAUSE_FETCH_MISALIGNED 0
#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ILLEGAL 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_LOAD_MISALIGNED 4
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_STORE_MISALIGNED 6
#define CAUSE_STORE_ACCESS 7
#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_S 9
#define CAUSE_ECALL_M 11
#define CAUSE_FETCH_PAGE 12
#define CAUSE_LOAD_PAGE 13
#define CAUSE_STORE_PAGE 15
#define CAUSE_INTERRUPT (1ull << 63)

/* mstatus fields */
#define MSTATUS_SIE (1ull << 1)
#define MSTATUS_MIE (1ull << 3)
#define MSTATUS_SPIE (1ull << 5)
#define MSTATUS_MPIE (1ull << 7)
#define MSTATUS_SPP (1ull << 8)
#define MSTATUS_MPP (3ull << 11)
#define MSTATUS_FS (3ull << 13)
#define MSTATUS_MPRV (1ull << 17)
#define MSTATUS_SUM (1ull << 18)
#define MSTATUS_MXR (1ull << 19)
#define MSTATUS_TVM (1ull << 20)
#define MSTATUS_TW (1ull << 21)
#define MSTATUS_TSR (1ull << 22)
#define MSTATUS_UXL (3ull << 32)
#define MSTATUS_SXL (3ull << 34)
#define MSTATUS_SD (1ull << 63)

/* interrupt bits */
#define MIP_SSIP (1ull << 1)
#define MIP_MSIP (1ull << 3)
#define MIP_STIP (1ull << 5)
#define MIP_MTIP (1ull << 7)
#define MIP_SEIP (1ull << 9)
#define MIP_MEIP (1ull << 11)
#define MIP_BUSERR (1ull << 16)

#define MENVCFG_FIOM 1ull
#define MENVCFG_ADUE (1ull << 61)

#define CSR_MBUSERR 0x7c0
#define MBUSERR_VALID (1ull << 63)

#define PMP_ENTRIES 16
#define PMP_SHIFT_G 10

/* access types */
enum { ACC_FETCH, ACC_LOAD, ACC_STORE };

/* one logged register or csr write; key orders them as the commit log does */
typedef struct {
  int kind; /* 0 x, 1 f, 4 csr */
  int index;
  uint64_t value;
} ref_regw_t;

typedef struct {
  int n_regw;
  ref_regw_t regw[8];
  int n_load;
  uint64_t load_addr[4];
  int n_store;
  uint64_t store_addr[4];
  uint64_t store_data[4];
  int store_size[4];
  uint64_t store_paddr[4];
  int io_load;
  int nondet;
} ref_log_t;

typedef struct {
  uint64_t x[32];
  uint64_t f[32];
  uint64_t pc;
  int priv;

  uint64_t mstatus;
  uint64_t medeleg, mideleg;
  uint64_t mie, mip; /* mip holds the software-writable bits */
  uint64_t mip_in;   /* msip, mtip, meip, seip inputs */
  uint64_t mtvec, mscratch, mepc, mcause, mtval;
  uint64_t stvec, sscratch, sepc, scause, stval;
  uint64_t satp;
  uint64_t mcounteren, scounteren, mcountinhibit;
  uint64_t menvcfg, senvcfg;
  uint64_t mhpmevent[32];
  uint64_t mhpmcounter[32];
  uint64_t minstret, mcycle;
  uint64_t fflags, frm;
  uint8_t pmpcfg[PMP_ENTRIES];
  uint64_t pmpaddr[PMP_ENTRIES];
  uint64_t mbuserr;
  uint64_t mhartid;
  uint64_t mtime;

  int res_valid;
  uint64_t res_line;

  /* memory */
  uint64_t main_base, main_size, main1_base, main1_size;
  uint8_t *main_mem, *main1_mem;
  uint8_t dev_mem[REF_DEV_SIZE];
  int tohost_written;
  uint64_t tohost_value;

  /* per-instruction results */
  ref_log_t log;
  int minstret_written;
  int csr_written;
  int csr_addr;
  uint64_t csr_value;
  int rd_valid, rd_fp, rd;
  int trap_pending;
  uint64_t trap_cause, trap_tval;
} ref_hart_t;

extern ref_hart_t ref_hart;

/* exception thrown out of an instruction */
typedef struct {
  uint64_t cause;
  uint64_t tval;
} ref_trap_t;

/* memory and translation */
int ref_mem_init(ref_hart_t *h);
int ref_load_elf(ref_hart_t *h, const char *path, uint64_t *entry);
int ref_is_main(ref_hart_t *h, uint64_t pa, uint64_t size);
uint8_t *ref_phys_ptr(ref_hart_t *h, uint64_t pa);
int ref_fetch16(ref_hart_t *h, uint64_t va, uint16_t *parcel, ref_trap_t *t);
int ref_load(ref_hart_t *h, uint64_t va, int size, uint64_t *value,
             int atomic, ref_trap_t *t);
int ref_store(ref_hart_t *h, uint64_t va, int size, uint64_t value,
              int atomic, ref_trap_t *t);
int ref_amo_translate(ref_hart_t *h, uint64_t va, int size, int is_lr,
                      uint64_t *pa, ref_trap_t *t);
uint64_t ref_phys_read(ref_hart_t *h, uint64_t pa, int size);
void ref_phys_write(ref_hart_t *h, uint64_t pa, int size, uint64_t value);

/* csrs and traps */
void ref_csr_reset(ref_hart_t *h);
int ref_csr_read(ref_hart_t *h, int csr, uint64_t *value, int *nondet);
int ref_csr_write(ref_hart_t *h, int csr, uint64_t value);
int ref_csr_access_ok(ref_hart_t *h, int csr, int write);
void ref_take_trap(ref_hart_t *h, uint64_t cause, uint64_t tval);
uint64_t ref_pending_interrupt(ref_hart_t *h);
uint64_t ref_mip_read(ref_hart_t *h);
void ref_log_csr(ref_hart_t *h, int csr, uint64_t value);
void ref_dirty_fs(ref_hart_t *h);
const char *ref_csr_name(int csr);

/* execution */
int ref_step(ref_hart_t *h, uint32_t *insn_out, int *trapped);
void ref_write_x(ref_hart_t *h, int rd, uint64_t value);

#endif
