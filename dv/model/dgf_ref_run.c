#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <inttypes.h>

#include "dgf_ref_priv.h"

/*
 * Runs an ELF on the model until tohost is written and prints the commit log
 * in the layout of Spike's --log-commits. The test devices are storage, except
 * that the interrupt-control word drives meip, seip and msip and the timer
 * pends mtip while mtime >= mtimecmp, with mtime counting cycles.
 */

#define BOOT_ROM_DTB 0x1020ull
#define BOOT_ROM_INSTRUCTIONS 5
#define DEVICE_IRQ 0x10000010ull
#define DEVICE_MTIMECMP 0x10000018ull

static void drive_interrupts(ref_hart_t *h) {
  uint64_t control = ref_phys_read(h, DEVICE_IRQ, 8);
  uint64_t mip = 0;

  if (control & 1) mip |= MIP_MEIP;
  if (control & 2) mip |= MIP_SEIP;
  if (control & 4) mip |= MIP_MSIP;
  if (h->mtime >= ref_phys_read(h, DEVICE_MTIMECMP, 8)) mip |= MIP_MTIP;
  dgf_ref_set_mip(mip);
}

static void usage(void) {
  fprintf(stderr,
          "usage: dgf_ref_run [--pc ADDR] [--hartid N] [--max-insns N]\n"
          "                   [--boot-rom-state] [--mark-nondet] ELF\n");
  exit(2);
}

static int regw_key(const ref_regw_t *w) { return w->index << 4 | w->kind; }

static int compare_regw(const void *left, const void *right) {
  return regw_key(left) - regw_key(right);
}

static void print_commit(ref_hart_t *h, int priv, uint64_t pc, uint32_t insn,
                         int mark_nondet) {
  ref_log_t *log = &h->log;

  printf("core   0: %d 0x%016" PRIx64, priv, pc);
  if ((insn & 3) == 3)
    printf(" (0x%08" PRIx32 ")", insn);
  else
    printf(" (0x%04" PRIx32 ")", insn);

  /* the simulator lists register writes ordered by register key */
  qsort(log->regw, (size_t)log->n_regw, sizeof log->regw[0], compare_regw);
  for (int i = 0; i < log->n_regw; i++) {
    ref_regw_t *w = &log->regw[i];
    if (w->kind == 4)
      printf(" c%d_%s 0x%016" PRIx64, w->index, ref_csr_name(w->index), w->value);
    else
      printf(" %c%-2d 0x%016" PRIx64, w->kind ? 'f' : 'x', w->index, w->value);
  }
  for (int i = 0; i < log->n_load; i++)
    printf(" mem 0x%016" PRIx64, log->load_addr[i]);
  for (int i = 0; i < log->n_store; i++)
    printf(" mem 0x%016" PRIx64 " 0x%0*" PRIx64, log->store_addr[i],
           2 * log->store_size[i], log->store_data[i]);
  if (mark_nondet && log->nondet) printf(" #nondet");
  printf("\n");
}

int main(int argc, char **argv) {
  uint64_t reset_pc = REF_MAIN_BASE_DEFAULT;
  uint64_t hart_id = 0;
  uint64_t max_insns = 10000000;
  int boot_rom_state = 0;
  int mark_nondet = 0;
  const char *elf = NULL;
  ref_hart_t *h = &ref_hart;
  uint64_t value;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--pc") && i + 1 < argc)
      reset_pc = strtoull(argv[++i], NULL, 0);
    else if (!strcmp(argv[i], "--hartid") && i + 1 < argc)
      hart_id = strtoull(argv[++i], NULL, 0);
    else if (!strcmp(argv[i], "--max-insns") && i + 1 < argc)
      max_insns = strtoull(argv[++i], NULL, 0);
    else if (!strcmp(argv[i], "--boot-rom-state"))
      boot_rom_state = 1;
    else if (!strcmp(argv[i], "--mark-nondet"))
      mark_nondet = 1;
    else if (argv[i][0] == '-' || elf)
      usage();
    else
      elf = argv[i];
  }
  if (!elf) usage();

  if (dgf_ref_init(elf, reset_pc, hart_id)) {
    fprintf(stderr, "cannot load %s\n", elf);
    return 2;
  }

  /* registers and instret as Spike's boot ROM leaves them at the entry */
  if (boot_rom_state) {
    h->x[5] = reset_pc;
    h->x[10] = hart_id;
    h->x[11] = BOOT_ROM_DTB;
    h->minstret = BOOT_ROM_INSTRUCTIONS;
    h->mcycle = BOOT_ROM_INSTRUCTIONS;
    h->menvcfg = 0;
  }

  for (uint64_t count = 0; count < max_insns; count++) {
    uint64_t cause;
    uint64_t pc = h->pc;
    int priv = h->priv;
    uint32_t insn;
    int trapped;

    h->mtime = h->mcycle;
    drive_interrupts(h);
    cause = ref_pending_interrupt(h);
    if (cause) {
      ref_take_trap(h, cause, 0);
      continue;
    }
    ref_step(h, &insn, &trapped);
    if (trapped) continue;
    print_commit(h, priv, pc, insn, mark_nondet);
    if (dgf_ref_tohost(&value)) {
      fflush(stdout);
      if (value == 1) return 0;
      fprintf(stderr, "tohost 0x%" PRIx64 " (fail code %" PRIu64 ")\n", value,
              value >> 1);
      return 1;
    }
  }
  fflush(stdout);
  fprintf(stderr, "no tohost write within %" PRIu64 " instructions\n", max_insns);
  return 3;
}
