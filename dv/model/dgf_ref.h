#ifndef DGF_REF_H
#define DGF_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* effects of one retired instruction */
typedef struct {
  uint64_t pc;
  uint32_t insn;       /* 16-bit parcel in the low half for compressed code */
  int      trap;       /* 1 when the instruction trapped instead of retiring */
  uint64_t cause;      /* mcause or scause value written by the trap */
  uint64_t tval;
  int      rd_valid;   /* integer or FP register written */
  int      rd_fp;
  int      rd;
  uint64_t rd_value;
  int      mem_valid;  /* store, SC success or AMO write */
  uint64_t mem_paddr;
  uint64_t mem_data;   /* right-aligned */
  int      mem_size;   /* bytes */
  int      csr_valid;
  int      csr;
  uint64_t csr_value;
  int      nondet;     /* rd value is not predictable (counter, time, device read) */
  uint64_t next_pc;
  int      priv;       /* privilege after the instruction */
} dgf_ref_commit_t;

/* the DPI-C entry points, all return 0 on success */
int  dgf_ref_init(const char *elf_path, uint64_t reset_pc, uint64_t hart_id);
int  dgf_ref_step(uint64_t *pc, uint32_t *insn, int *trap, uint64_t *cause,
                  uint64_t *tval, int *rd_valid, int *rd_fp, int *rd,
                  uint64_t *rd_value, int *mem_valid, uint64_t *mem_paddr,
                  uint64_t *mem_data, int *mem_size, int *nondet,
                  uint64_t *next_pc);
int  dgf_ref_interrupt(uint64_t cause);
int  dgf_ref_exception(uint64_t cause, uint64_t tval);
void dgf_ref_set_rd(uint64_t value);
void dgf_ref_drop_reservation(void);
void dgf_ref_set_mip(uint64_t mip);
void dgf_ref_set_time(uint64_t mtime);
uint64_t dgf_ref_read_reg(int fp, int index);
uint64_t dgf_ref_read_csr(int csr);
/* returns 1 once tohost has been written, with its value */
int  dgf_ref_tohost(uint64_t *value);

/* additions: memory map (before init), full commit record, csr sync */
int  dgf_ref_config(uint64_t main_base, uint64_t main_size,
                    uint64_t main1_base, uint64_t main1_size);
int  dgf_ref_step_commit(dgf_ref_commit_t *commit);
int  dgf_ref_write_csr(int csr, uint64_t value);
void dgf_ref_set_buserr(int kind, uint64_t paddr);

#ifdef __cplusplus
}
#endif

#endif
