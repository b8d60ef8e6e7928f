#include <stdlib.h>
#include <string.h>

#include "dgf_ref_priv.h"

ref_hart_t ref_hart;

static uint64_t config_main_base = REF_MAIN_BASE_DEFAULT;
static uint64_t config_main_size = REF_MAIN_SIZE_DEFAULT;
static uint64_t config_main1_base;
static uint64_t config_main1_size;

static struct {
  uint64_t pc;
  uint32_t insn;
} last;

int dgf_ref_config(uint64_t main_base, uint64_t main_size, uint64_t main1_base,
                   uint64_t main1_size) {
  if (!main_size || (main_base | main_size) & 0xfff) return -1;
  config_main_base = main_base;
  config_main_size = main_size;
  config_main1_base = main1_base;
  config_main1_size = main1_size;
  return 0;
}

int dgf_ref_init(const char *elf_path, uint64_t reset_pc, uint64_t hart_id) {
  ref_hart_t *h = &ref_hart;
  uint8_t *main_mem = h->main_mem;
  uint8_t *main1_mem = h->main1_mem;
  uint64_t entry;

  memset(h, 0, sizeof *h);
  h->main_mem = main_mem;
  h->main1_mem = main1_mem;
  h->main_base = config_main_base;
  h->main_size = config_main_size;
  h->main1_base = config_main1_base;
  h->main1_size = config_main1_size;
  if (ref_mem_init(h)) return -1;
  ref_csr_reset(h);
  h->mhartid = hart_id;
  if (ref_load_elf(h, elf_path, &entry)) return -1;
  h->pc = reset_pc;
  return 0;
}

int dgf_ref_step_commit(dgf_ref_commit_t *c) {
  ref_hart_t *h = &ref_hart;
  uint32_t insn;
  int trapped;

  memset(c, 0, sizeof *c);
  c->pc = h->pc;
  ref_step(h, &insn, &trapped);
  last.pc = c->pc;
  last.insn = insn;
  c->insn = insn;
  c->trap = trapped;
  if (trapped) {
    c->cause = h->trap_cause;
    c->tval = h->trap_tval;
  } else {
    c->rd_valid = h->rd_valid;
    c->rd_fp = h->rd_fp;
    c->rd = h->rd;
    c->rd_value = h->rd_valid ? (h->rd_fp ? h->f[h->rd] : h->x[h->rd]) : 0;
    c->mem_valid = h->log.n_store > 0;
    c->mem_paddr = h->log.store_paddr[0];
    c->mem_data = h->log.store_data[0];
    c->mem_size = h->log.store_size[0];
    c->csr_valid = h->csr_written;
    c->csr = h->csr_addr;
    c->csr_value = h->csr_value;
    c->nondet = h->log.nondet;
  }
  c->next_pc = h->pc;
  c->priv = h->priv;
  return 0;
}

int dgf_ref_step(uint64_t *pc, uint32_t *insn, int *trap, uint64_t *cause,
                 uint64_t *tval, int *rd_valid, int *rd_fp, int *rd,
                 uint64_t *rd_value, int *mem_valid, uint64_t *mem_paddr,
                 uint64_t *mem_data, int *mem_size, int *nondet,
                 uint64_t *next_pc) {
  dgf_ref_commit_t c;
  int status = dgf_ref_step_commit(&c);
  *pc = c.pc;
  *insn = c.insn;
  *trap = c.trap;
  *cause = c.cause;
  *tval = c.tval;
  *rd_valid = c.rd_valid;
  *rd_fp = c.rd_fp;
  *rd = c.rd;
  *rd_value = c.rd_value;
  *mem_valid = c.mem_valid;
  *mem_paddr = c.mem_paddr;
  *mem_data = c.mem_data;
  *mem_size = c.mem_size;
  *nondet = c.nondet;
  *next_pc = c.next_pc;
  return status;
}

/* the core took an interrupt before the next instruction */
int dgf_ref_interrupt(uint64_t cause) {
  ref_hart_t *h = &ref_hart;
  ref_take_trap(h, cause | CAUSE_INTERRUPT, 0);
  return 0;
}

/* the core took an exception the model cannot foresee, a fill answered with an error */
int dgf_ref_exception(uint64_t cause, uint64_t tval) {
  ref_hart_t *h = &ref_hart;
  if (cause & CAUSE_INTERRUPT) return -1;
  h->trap_cause = cause;
  h->trap_tval = tval;
  ref_take_trap(h, cause, tval);
  return 0;
}

/* the core's value for the last nondet result */
void dgf_ref_set_rd(uint64_t value) {
  ref_hart_t *h = &ref_hart;
  if (!h->rd_valid) return;
  if (h->rd_fp)
    h->f[h->rd] = value;
  else if (h->rd)
    h->x[h->rd] = value;
}

/* the core lost the reservation to an eviction, which the model cannot see */
void dgf_ref_drop_reservation(void) { ref_hart.res_valid = 0; }

void dgf_ref_set_mip(uint64_t mip) {
  ref_hart.mip_in = mip & (MIP_MSIP | MIP_MTIP | MIP_MEIP | MIP_SEIP);
}

void dgf_ref_set_time(uint64_t mtime) { ref_hart.mtime = mtime; }

uint64_t dgf_ref_read_reg(int fp, int index) {
  if (index < 0 || index > 31) return 0;
  return fp ? ref_hart.f[index] : ref_hart.x[index];
}

uint64_t dgf_ref_read_csr(int csr) {
  uint64_t value = 0;
  int nondet;
  if (csr == 0xb01) return ref_hart.mcycle;
  if (ref_csr_read(&ref_hart, csr, &value, &nondet)) return 0;
  return value;
}

int dgf_ref_write_csr(int csr, uint64_t value) {
  ref_hart_t *h = &ref_hart;
  int status = ref_csr_write(h, csr, value);
  memset(&h->log, 0, sizeof h->log);
  h->csr_written = 0;
  h->minstret_written = 0;
  return status;
}

/* hardware capture of an error that no instruction can take */
void dgf_ref_set_buserr(int kind, uint64_t paddr) {
  ref_hart_t *h = &ref_hart;
  if (h->mbuserr & MBUSERR_VALID) {
    h->mbuserr |= 1ull << 59;
    return;
  }
  h->mbuserr = MBUSERR_VALID | ((uint64_t)(kind & 7) << 60) |
               (paddr & (REF_PA_LIMIT - 1));
}

int dgf_ref_tohost(uint64_t *value) {
  *value = ref_hart.tohost_value;
  return ref_hart.tohost_written;
}
