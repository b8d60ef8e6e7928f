#include <stdio.h>
#include <string.h>

#include "dgf_ref_priv.h"

#define MISA_VALUE                                                          \
  ((2ull << 62) | (1u << ('A' - 'A')) | (1u << ('C' - 'A')) |               \
   (1u << ('D' - 'A')) | (1u << ('F' - 'A')) | (1u << ('I' - 'A')) |        \
   (1u << ('M' - 'A')) | (1u << ('S' - 'A')) | (1u << ('U' - 'A')))

#define MSTATUS_WRITABLE                                                    \
  (MSTATUS_SIE | MSTATUS_MIE | MSTATUS_SPIE | MSTATUS_MPIE | MSTATUS_SPP |  \
   MSTATUS_MPP | MSTATUS_FS | MSTATUS_MPRV | MSTATUS_SUM | MSTATUS_MXR |    \
   MSTATUS_TVM | MSTATUS_TW | MSTATUS_TSR)
#define SSTATUS_VISIBLE                                                     \
  (MSTATUS_SIE | MSTATUS_SPIE | MSTATUS_SPP | MSTATUS_FS | MSTATUS_SUM |     \
   MSTATUS_MXR | MSTATUS_UXL | MSTATUS_SD)
#define SSTATUS_WRITABLE                                                    \
  (MSTATUS_SIE | MSTATUS_SPIE | MSTATUS_SPP | MSTATUS_FS | MSTATUS_SUM |     \
   MSTATUS_MXR)

#define MEDELEG_WRITABLE 0xb3feull
#define MIDELEG_WRITABLE (MIP_SSIP | MIP_STIP | MIP_SEIP)
#define MIE_WRITABLE                                                        \
  (MIP_SSIP | MIP_MSIP | MIP_STIP | MIP_MTIP | MIP_SEIP | MIP_MEIP |         \
   MIP_BUSERR)
#define MIP_WRITABLE (MIP_SSIP | MIP_STIP | MIP_SEIP)
#define COUNTINHIBIT_WRITABLE 0x1fdull
#define HPM_FIRST 3
#define HPM_LAST 8

/* pmpaddr holds physical address bits 39:2; satp.ppn physical bits 39:12 */
#define PMPADDR_MASK ((1ull << 38) - 1)
#define SATP_PPN_MASK ((1ull << 28) - 1)
#define SATP_ASID_MASK (0xffffull << 44)
#define MBUSERR_WRITABLE ((0xfull << 59) | ((1ull << 40) - 1))

void ref_csr_reset(ref_hart_t *h) {
  h->priv = PRV_M;
  h->mstatus = MSTATUS_UXL & (2ull << 32);
  h->mstatus |= MSTATUS_SXL & (2ull << 34);
  h->medeleg = h->mideleg = 0;
  h->mie = h->mip = 0;
  h->mtvec = h->mscratch = h->mepc = h->mcause = h->mtval = 0;
  h->stvec = h->sscratch = h->sepc = h->scause = h->stval = 0;
  h->satp = 0;
  h->mcounteren = h->scounteren = h->mcountinhibit = 0;
  h->menvcfg = MENVCFG_ADUE;
  h->senvcfg = 0;
  memset(h->mhpmevent, 0, sizeof h->mhpmevent);
  memset(h->mhpmcounter, 0, sizeof h->mhpmcounter);
  h->minstret = h->mcycle = 0;
  h->fflags = h->frm = 0;
  memset(h->pmpcfg, 0, sizeof h->pmpcfg);
  memset(h->pmpaddr, 0, sizeof h->pmpaddr);
  h->mbuserr = 0;
  h->res_valid = 0;
}

uint64_t ref_mip_read(ref_hart_t *h) {
  uint64_t value = h->mip | h->mip_in;
  if (h->mbuserr & MBUSERR_VALID) value |= MIP_BUSERR;
  return value;
}

static uint64_t mstatus_read(ref_hart_t *h) {
  uint64_t value = h->mstatus;
  if ((value & MSTATUS_FS) == MSTATUS_FS) value |= MSTATUS_SD;
  return value;
}

static int is_counter(int csr) { return csr >= 0xc00 && csr <= 0xc1f; }

static int is_fp_csr(int csr) { return csr >= 0x001 && csr <= 0x003; }

static int implemented(int csr) {
  if (is_fp_csr(csr) || is_counter(csr)) return 1;
  if (csr >= 0x323 && csr <= 0x33f) return 1;
  if (csr >= 0xb03 && csr <= 0xb1f) return 1;
  if (csr >= 0x3b0 && csr <= 0x3bf) return 1;
  switch (csr) {
    case 0x100: case 0x104: case 0x105: case 0x106: case 0x10a:
    case 0x140: case 0x141: case 0x142: case 0x143: case 0x144:
    case 0x180:
    case 0xf11: case 0xf12: case 0xf13: case 0xf14: case 0xf15:
    case 0x300: case 0x301: case 0x302: case 0x303: case 0x304:
    case 0x305: case 0x306: case 0x30a: case 0x320:
    case 0x340: case 0x341: case 0x342: case 0x343: case 0x344:
    case 0x3a0: case 0x3a2:
    case 0xb00: case 0xb02:
    case CSR_MBUSERR:
      return 1;
    default:
      return 0;
  }
}

int ref_csr_access_ok(ref_hart_t *h, int csr, int write) {
  if (!implemented(csr)) return 0;
  if (h->priv < ((csr >> 8) & 3)) return 0;
  if (write && ((csr >> 10) & 3) == 3) return 0;
  if (csr == 0x180 && h->priv == PRV_S && (h->mstatus & MSTATUS_TVM)) return 0;
  if (is_fp_csr(csr) && !(h->mstatus & MSTATUS_FS)) return 0;
  if (is_counter(csr)) {
    int bit = csr - 0xc00;
    if (h->priv < PRV_M && !((h->mcounteren >> bit) & 1)) return 0;
    if (h->priv < PRV_S && !((h->scounteren >> bit) & 1)) return 0;
  }
  return 1;
}

int ref_csr_read(ref_hart_t *h, int csr, uint64_t *value, int *nondet) {
  *nondet = 0;
  if (is_counter(csr) || (csr >= 0xb00 && csr <= 0xb1f)) {
    int index = csr & 0x1f;
    if (index == 2) {
      *value = h->minstret;
    } else if (index == 1) {
      if (csr == 0xb01) return -1;
      *value = h->mtime;
      *nondet = 1;
    } else if (index == 0) {
      *value = h->mcycle;
      *nondet = 1;
    } else if (index >= HPM_FIRST && index <= HPM_LAST) {
      *value = h->mhpmcounter[index];
      *nondet = 1;
    } else {
      *value = 0;
    }
    return 0;
  }
  if (csr >= 0x323 && csr <= 0x33f) {
    *value = h->mhpmevent[csr - 0x320];
    return 0;
  }
  if (csr >= 0x3b0 && csr <= 0x3bf) {
    int i = csr - 0x3b0;
    uint64_t address = h->pmpaddr[i];
    uint64_t grain = (1ull << PMP_SHIFT_G) - 1;
    /* NAPOT reads low bits as ones, OFF and TOR as zeros */
    if ((h->pmpcfg[i] & 0x18) == 0x18)
      address |= grain >> 1;
    else
      address &= ~grain;
    *value = address;
    return 0;
  }
  switch (csr) {
    case 0x001: *value = h->fflags; break;
    case 0x002: *value = h->frm; break;
    case 0x003: *value = (h->frm << 5) | h->fflags; break;
    case 0x100: *value = mstatus_read(h) & SSTATUS_VISIBLE; break;
    case 0x104: *value = h->mie & h->mideleg; break;
    case 0x105: *value = h->stvec; break;
    case 0x106: *value = h->scounteren; break;
    case 0x10a: *value = h->senvcfg; break;
    case 0x140: *value = h->sscratch; break;
    case 0x141: *value = h->sepc; break;
    case 0x142: *value = h->scause; break;
    case 0x143: *value = h->stval; break;
    case 0x144: *value = ref_mip_read(h) & h->mideleg; break;
    case 0x180: *value = h->satp; break;
    case 0xf11: case 0xf12: case 0xf13: case 0xf15: *value = 0; break;
    case 0xf14: *value = h->mhartid; break;
    case 0x300: *value = mstatus_read(h); break;
    case 0x301: *value = MISA_VALUE; break;
    case 0x302: *value = h->medeleg; break;
    case 0x303: *value = h->mideleg; break;
    case 0x304: *value = h->mie; break;
    case 0x305: *value = h->mtvec; break;
    case 0x306: *value = h->mcounteren; break;
    case 0x30a: *value = h->menvcfg; break;
    case 0x320: *value = h->mcountinhibit; break;
    case 0x340: *value = h->mscratch; break;
    case 0x341: *value = h->mepc; break;
    case 0x342: *value = h->mcause; break;
    case 0x343: *value = h->mtval; break;
    case 0x344: *value = ref_mip_read(h); break;
    case 0x3a0: case 0x3a2: {
      int base = (csr - 0x3a0) * 4;
      *value = 0;
      for (int i = 0; i < 8; i++)
        *value |= (uint64_t)h->pmpcfg[base + i] << (8 * i);
      break;
    }
    case CSR_MBUSERR: *value = h->mbuserr; break;
    default: return -1;
  }
  return 0;
}

static void pmpcfg_write(ref_hart_t *h, int base, uint64_t value) {
  for (int i = 0; i < 8; i++) {
    int entry = base + i;
    uint8_t cfg = (uint8_t)(value >> (8 * i)) & 0x9f;
    if (h->pmpcfg[entry] & 0x80) continue;
    /* NA4 is not selectable with a 4 KiB grain, W without R is reserved */
    if ((cfg & 0x18) == 0x10) cfg |= 0x18;
    if (!(cfg & 0x01)) cfg &= (uint8_t)~0x02;
    h->pmpcfg[entry] = cfg;
  }
}

static int pmpaddr_locked(ref_hart_t *h, int i) {
  if (h->pmpcfg[i] & 0x80) return 1;
  if (i + 1 < PMP_ENTRIES && (h->pmpcfg[i + 1] & 0x80) &&
      (h->pmpcfg[i + 1] & 0x18) == 0x08)
    return 1;
  return 0;
}

static uint64_t legal_priv(uint64_t mpp) { return mpp == 2 ? PRV_U : mpp; }

/* returns -1 for an unknown csr; the caller has checked access */
int ref_csr_write(ref_hart_t *h, int csr, uint64_t value) {
  int index = csr & 0x1f;

  if (csr >= 0xb00 && csr <= 0xb1f) {
    if (index == 0) h->mcycle = value;
    if (index == 2) {
      h->minstret = value;
      h->minstret_written = 1;
    }
    if (index >= HPM_FIRST && index <= HPM_LAST) h->mhpmcounter[index] = value;
    goto logged;
  }
  if (csr >= 0x323 && csr <= 0x33f) {
    if (csr - 0x320 <= HPM_LAST) h->mhpmevent[csr - 0x320] = value;
    goto logged;
  }
  if (csr >= 0x3b0 && csr <= 0x3bf) {
    /* the log carries the stored address, before the grain is applied */
    if (!pmpaddr_locked(h, csr - 0x3b0))
      h->pmpaddr[csr - 0x3b0] = value & PMPADDR_MASK;
    h->csr_written = 1;
    h->csr_addr = csr;
    h->csr_value = h->pmpaddr[csr - 0x3b0];
    ref_log_csr(h, csr, h->csr_value);
    return 0;
  }

  switch (csr) {
    case 0x001:
      h->fflags = value & 0x1f;
      ref_dirty_fs(h);
      break;
    case 0x002:
      h->frm = value & 7;
      ref_dirty_fs(h);
      break;
    case 0x003:
      h->fflags = value & 0x1f;
      h->frm = (value >> 5) & 7;
      ref_dirty_fs(h);
      break;
    case 0x100:
      h->mstatus = (h->mstatus & ~SSTATUS_WRITABLE) | (value & SSTATUS_WRITABLE);
      break;
    case 0x104:
      h->mie = (h->mie & ~h->mideleg) | (value & h->mideleg);
      break;
    case 0x105: h->stvec = value & ~2ull; break;
    case 0x106: h->scounteren = value & 0xffffffffull; break;
    case 0x10a: h->senvcfg = value & MENVCFG_FIOM; break;
    case 0x140: h->sscratch = value; break;
    case 0x141: h->sepc = value & ~1ull; break;
    case 0x142: h->scause = value; break;
    case 0x143: h->stval = value; break;
    case 0x144:
      h->mip = (h->mip & ~(MIP_SSIP & h->mideleg)) | (value & MIP_SSIP & h->mideleg);
      break;
    case 0x180: {
      uint64_t mode = value >> 60;
      if (mode == 0 || mode == 8 || mode == 9)
        h->satp = (value & (0xfull << 60)) | (value & SATP_ASID_MASK) |
                  (value & SATP_PPN_MASK);
      break;
    }
    case 0x300: {
      uint64_t next = (h->mstatus & ~MSTATUS_WRITABLE) | (value & MSTATUS_WRITABLE);
      uint64_t mpp = legal_priv((next & MSTATUS_MPP) >> 11);
      h->mstatus = (next & ~MSTATUS_MPP) | (mpp << 11);
      break;
    }
    case 0x301: return 0;
    case 0x302: h->medeleg = value & MEDELEG_WRITABLE; break;
    case 0x303: h->mideleg = value & MIDELEG_WRITABLE; break;
    case 0x304: h->mie = value & MIE_WRITABLE; break;
    case 0x305: h->mtvec = value & ~2ull; break;
    case 0x306: h->mcounteren = value & 0xffffffffull; break;
    case 0x30a:
      h->menvcfg = value & (MENVCFG_FIOM | MENVCFG_ADUE);
      break;
    case 0x320: h->mcountinhibit = value & COUNTINHIBIT_WRITABLE; break;
    case 0x340: h->mscratch = value; break;
    case 0x341: h->mepc = value & ~1ull; break;
    case 0x342: h->mcause = value; break;
    case 0x343: h->mtval = value; break;
    case 0x344: h->mip = value & MIP_WRITABLE; break;
    case 0x3a0: case 0x3a2: pmpcfg_write(h, (csr - 0x3a0) * 4, value); break;
    case CSR_MBUSERR: h->mbuserr = value & MBUSERR_WRITABLE; break;
    default: return -1;
  }

logged:
  {
    uint64_t written;
    int nondet;
    if (ref_csr_read(h, csr, &written, &nondet) == 0) {
      h->csr_written = 1;
      h->csr_addr = csr;
      h->csr_value = written;
      /* fcsr is logged as its two fields, s views as the m register */
      if (csr == 0x003) {
        ref_log_csr(h, 0x001, h->fflags);
        ref_log_csr(h, 0x002, h->frm);
      } else if (csr == 0x100) {
        ref_log_csr(h, 0x300, mstatus_read(h));
      } else if (csr == 0x104) {
        ref_log_csr(h, 0x104, written);
        ref_log_csr(h, 0x304, h->mie);
      } else if (csr == 0x144) {
        ref_log_csr(h, 0x344, ref_mip_read(h));
      } else {
        ref_log_csr(h, csr, written);
      }
    }
  }
  return 0;
}

void ref_log_csr(ref_hart_t *h, int csr, uint64_t value) {
  ref_log_t *log = &h->log;
  for (int i = 0; i < log->n_regw; i++) {
    if (log->regw[i].kind == 4 && log->regw[i].index == csr) {
      log->regw[i].value = value;
      return;
    }
  }
  if (log->n_regw < 8) {
    log->regw[log->n_regw].kind = 4;
    log->regw[log->n_regw].index = csr;
    log->regw[log->n_regw].value = value;
    log->n_regw++;
  }
}

void ref_dirty_fs(ref_hart_t *h) {
  if ((h->mstatus & MSTATUS_FS) != MSTATUS_FS) {
    h->mstatus |= MSTATUS_FS;
    ref_log_csr(h, 0x300, mstatus_read(h));
  }
}

void ref_take_trap(ref_hart_t *h, uint64_t cause, uint64_t tval) {
  int interrupt = (cause >> 63) != 0;
  uint64_t code = cause & ~CAUSE_INTERRUPT;
  uint64_t delegated = interrupt ? h->mideleg : h->medeleg;
  int to_s = h->priv <= PRV_S && code < 64 && ((delegated >> code) & 1);

  h->res_valid = 0;
  if (to_s) {
    uint64_t base = h->stvec & ~3ull;
    h->sepc = h->pc;
    h->scause = cause;
    h->stval = tval;
    h->mstatus &= ~(MSTATUS_SPIE | MSTATUS_SPP);
    if (h->mstatus & MSTATUS_SIE) h->mstatus |= MSTATUS_SPIE;
    if (h->priv == PRV_S) h->mstatus |= MSTATUS_SPP;
    h->mstatus &= ~MSTATUS_SIE;
    h->priv = PRV_S;
    h->pc = (interrupt && (h->stvec & 1)) ? base + 4 * code : base;
  } else {
    uint64_t base = h->mtvec & ~3ull;
    h->mepc = h->pc;
    h->mcause = cause;
    h->mtval = tval;
    h->mstatus &= ~(MSTATUS_MPIE | MSTATUS_MPP);
    if (h->mstatus & MSTATUS_MIE) h->mstatus |= MSTATUS_MPIE;
    h->mstatus |= (uint64_t)h->priv << 11;
    h->mstatus &= ~MSTATUS_MIE;
    h->priv = PRV_M;
    h->pc = (interrupt && (h->mtvec & 1)) ? base + 4 * code : base;
  }
}

/* the interrupt the hart would take now, or 0 */
uint64_t ref_pending_interrupt(ref_hart_t *h) {
  static const int order[] = {11, 3, 7, 9, 1, 5, 16};
  uint64_t pending = ref_mip_read(h) & h->mie;
  int m_enabled = h->priv < PRV_M || (h->mstatus & MSTATUS_MIE);
  int s_enabled = h->priv < PRV_S || (h->priv == PRV_S && (h->mstatus & MSTATUS_SIE));
  uint64_t m_ints = m_enabled ? pending & ~h->mideleg : 0;
  uint64_t s_ints = s_enabled ? pending & h->mideleg : 0;
  uint64_t chosen = m_ints ? m_ints : s_ints;

  for (unsigned i = 0; i < sizeof order / sizeof order[0]; i++)
    if ((chosen >> order[i]) & 1) return CAUSE_INTERRUPT | (uint64_t)order[i];
  return 0;
}

const char *ref_csr_name(int csr) {
  static char name[32];
  static const struct {
    int csr;
    const char *name;
  } table[] = {
      {0x001, "fflags"},     {0x002, "frm"},        {0x003, "fcsr"},
      {0xc00, "cycle"},      {0xc01, "time"},       {0xc02, "instret"},
      {0x100, "sstatus"},    {0x104, "sie"},        {0x105, "stvec"},
      {0x106, "scounteren"}, {0x10a, "senvcfg"},    {0x140, "sscratch"},
      {0x141, "sepc"},       {0x142, "scause"},     {0x143, "stval"},
      {0x144, "sip"},        {0x180, "satp"},       {0xf11, "mvendorid"},
      {0xf12, "marchid"},    {0xf13, "mimpid"},     {0xf14, "mhartid"},
      {0xf15, "mconfigptr"}, {0x300, "mstatus"},    {0x301, "misa"},
      {0x302, "medeleg"},    {0x303, "mideleg"},    {0x304, "mie"},
      {0x305, "mtvec"},      {0x306, "mcounteren"}, {0x30a, "menvcfg"},
      {0x320, "mcountinhibit"}, {0x340, "mscratch"}, {0x341, "mepc"},
      {0x342, "mcause"},     {0x343, "mtval"},      {0x344, "mip"},
      {0x3a0, "pmpcfg0"},    {0x3a2, "pmpcfg2"},    {0xb00, "mcycle"},
      {0xb02, "minstret"},   {CSR_MBUSERR, "mbuserr"},
  };
  for (unsigned i = 0; i < sizeof table / sizeof table[0]; i++)
    if (table[i].csr == csr) return table[i].name;
  if (csr >= 0xc03 && csr <= 0xc1f)
    snprintf(name, sizeof name, "hpmcounter%d", csr - 0xc00);
  else if (csr >= 0xb03 && csr <= 0xb1f)
    snprintf(name, sizeof name, "mhpmcounter%d", csr - 0xb00);
  else if (csr >= 0x323 && csr <= 0x33f)
    snprintf(name, sizeof name, "mhpmevent%d", csr - 0x320);
  else if (csr >= 0x3b0 && csr <= 0x3bf)
    snprintf(name, sizeof name, "pmpaddr%d", csr - 0x3b0);
  else
    snprintf(name, sizeof name, "unknown_%03x", csr);
  return name;
}
