#include <inttypes.h>
#include <stdio.h>
#include <string.h>

#include "dgf_ref_priv.h"

/*
 * Split accesses through the model's own memory calls. Spike traps every
 * misaligned access, so these cases are written here with the results that
 * the privileged specification gives: the fault of the part at the lowest
 * address, xtval the first byte of that part, no byte written and no a/d bit
 * set when either part faults.
 */

#define PTE_V 0x01ull
#define PTE_R 0x02ull
#define PTE_W 0x04ull
#define PTE_U 0x10ull
#define PTE_A 0x40ull
#define PTE_D 0x80ull
#define LEAF (PTE_V | PTE_R | PTE_W | PTE_A)

#define MAIN 0x80000000ull
#define TABLES (MAIN + 0x100000ull)
#define FRAMES (MAIN + 0x200000ull)
#define FILL 0x5a5a5a5a5a5a5a5aull
#define STORED 0x0102030405060708ull

static int failures;
static int passes;
static uint64_t next_table;
static uint64_t next_frame;

static uint64_t pte_to(uint64_t pa, uint64_t flags) {
  return ((pa >> 12) << 10) | flags;
}

/* the pte of va's leaf, walking and allocating tables as needed */
static uint64_t leaf_address(ref_hart_t *h, uint64_t va, int levels) {
  uint64_t table = (h->satp & ((1ull << 44) - 1)) << 12;
  for (int level = levels - 1; level > 0; level--) {
    uint64_t entry = table + ((va >> (12 + 9 * level)) & 511) * 8;
    uint64_t pte = ref_phys_read(h, entry, 8);
    if (!(pte & PTE_V)) {
      pte = pte_to(next_table, PTE_V);
      next_table += 4096;
      ref_phys_write(h, entry, 8, pte);
    }
    table = (pte >> 10) << 12;
  }
  return table + ((va >> 12) & 511) * 8;
}

/* map va's page to a fresh frame filled with FILL; returns the pte address */
static uint64_t map(ref_hart_t *h, uint64_t va, int levels, uint64_t flags) {
  uint64_t entry = leaf_address(h, va, levels);
  for (uint64_t offset = 0; offset < 4096; offset += 8)
    ref_phys_write(h, next_frame + offset, 8, FILL);
  ref_phys_write(h, entry, 8, pte_to(next_frame, flags));
  next_frame += 4096;
  return entry;
}

static void setup(ref_hart_t *h, int levels, int priv) {
  memset(h, 0, sizeof *h);
  h->main_base = MAIN;
  h->main_size = 0x1000000;
  if (ref_mem_init(h)) {
    fprintf(stderr, "no memory\n");
    return;
  }
  ref_csr_reset(h);
  h->priv = priv;
  next_table = TABLES + 4096;
  next_frame = FRAMES;
  h->satp = ((levels == 3 ? 8ull : 9ull) << 60) | (TABLES >> 12);
  /* pmp lets s and u reach all of memory */
  h->pmpaddr[0] = ~0ull >> 10;
  h->pmpcfg[0] = 0x18 | 0x07;
}

static void check(const char *name, int condition) {
  if (condition) {
    passes++;
  } else {
    failures++;
    printf("FAIL %s\n", name);
  }
}

static uint64_t frame_of(ref_hart_t *h, uint64_t entry) {
  return (ref_phys_read(h, entry, 8) >> 10) << 12;
}

typedef struct {
  const char *name;
  int levels;
  int priv;
  uint64_t address;
  int size;
  int lower_mapped; /* 0 unmapped, 1 writable, 2 read-only */
  int upper_mapped;
  int fault;        /* 0, or the part that faults: 1 lower, 2 upper */
} boundary_case_t;

/* pages on both sides of a canonical boundary, or of the wrap to zero */
static void boundary(const boundary_case_t *c) {
  ref_hart_t *h = &ref_hart;
  uint64_t user = c->priv == PRV_U ? PTE_U : 0;
  uint64_t upper_va;
  uint64_t lower_entry = 0, upper_entry = 0;
  int lower_part = (int)(4096 - (c->address & 4095));
  char name[128];
  ref_trap_t trap;
  uint64_t value = 0;
  int result;

  setup(h, c->levels, c->priv);
  upper_va = c->address + (uint64_t)lower_part;
  if (c->lower_mapped)
    lower_entry = map(h, c->address, c->levels,
                      (c->lower_mapped == 1 ? LEAF : LEAF & ~PTE_W) | user);
  if (c->upper_mapped)
    upper_entry = map(h, upper_va, c->levels,
                      (c->upper_mapped == 1 ? LEAF : LEAF & ~PTE_W) | user);

  /* the store */
  memset(&trap, 0, sizeof trap);
  result = ref_store(h, c->address, c->size, STORED, 0, &trap);
  snprintf(name, sizeof name, "%s store result", c->name);
  check(name, (result != 0) == (c->fault != 0));
  if (c->fault) {
    snprintf(name, sizeof name, "%s store cause and tval", c->name);
    check(name, trap.cause == CAUSE_STORE_PAGE &&
                    trap.tval == (c->fault == 1 ? c->address : upper_va));
  }
  if (lower_entry) {
    uint64_t pte = ref_phys_read(h, lower_entry, 8);
    uint64_t bytes = ref_phys_read(h, frame_of(h, lower_entry) + 4088, 8);
    snprintf(name, sizeof name, "%s lower page", c->name);
    check(name, c->fault ? (bytes == FILL && !(pte & PTE_D))
                         : (pte & PTE_D) != 0);
  }
  if (upper_entry) {
    uint64_t pte = ref_phys_read(h, upper_entry, 8);
    uint64_t bytes = ref_phys_read(h, frame_of(h, upper_entry), 8);
    snprintf(name, sizeof name, "%s upper page", c->name);
    check(name, c->fault ? (bytes == FILL && !(pte & PTE_D))
                         : (pte & PTE_D) != 0);
  }

  /* the load of the same bytes, after the store */
  memset(&trap, 0, sizeof trap);
  result = ref_load(h, c->address, c->size, &value, 0, &trap);
  snprintf(name, sizeof name, "%s load", c->name);
  if (c->fault && (c->fault == 1 ? c->lower_mapped != 2 : c->upper_mapped != 2)) {
    check(name, result != 0 && trap.cause == CAUSE_LOAD_PAGE &&
                    trap.tval == (c->fault == 1 ? c->address : upper_va));
  } else if (c->fault) {
    /* read-only pages read the fill */
    check(name, result == 0 && value == (FILL & (~0ull >> (64 - 8 * c->size))));
  } else {
    check(name, result == 0 &&
                    value == (STORED & (~0ull >> (64 - 8 * c->size))));
  }
}

/* a crossing store's d bits, with the leaf ptes changed in memory */
static void dirty_case(const char *label, uint64_t lower_flags,
                       uint64_t upper_flags, int expect_fault,
                       uint64_t expect_tval_offset) {
  ref_hart_t *h = &ref_hart;
  uint64_t address = 0x40003ffcull;
  uint64_t lower_entry, upper_entry;
  ref_trap_t trap;
  char name[128];
  int result;

  setup(h, 3, PRV_S);
  lower_entry = map(h, address, 3, lower_flags);
  upper_entry = map(h, address + 4, 3, upper_flags);
  memset(&trap, 0, sizeof trap);
  result = ref_store(h, address, 8, STORED, 0, &trap);
  snprintf(name, sizeof name, "%s result", label);
  check(name, (result != 0) == expect_fault);
  if (expect_fault) {
    snprintf(name, sizeof name, "%s cause and tval", label);
    check(name, trap.cause == CAUSE_STORE_PAGE &&
                    trap.tval == address + expect_tval_offset);
  }
  snprintf(name, sizeof name, "%s d bits", label);
  if (expect_fault)
    check(name, !(ref_phys_read(h, lower_entry, 8) & PTE_D) &&
                    !(ref_phys_read(h, upper_entry, 8) & PTE_D));
  else
    check(name, (ref_phys_read(h, lower_entry, 8) & PTE_D) &&
                    (ref_phys_read(h, upper_entry, 8) & PTE_D));
  snprintf(name, sizeof name, "%s bytes", label);
  check(name, expect_fault
                  ? ref_phys_read(h, frame_of(h, lower_entry) + 4092, 4) ==
                            (FILL & 0xffffffff) &&
                        ref_phys_read(h, frame_of(h, upper_entry), 4) ==
                            (FILL & 0xffffffff)
                  : ref_phys_read(h, frame_of(h, lower_entry) + 4092, 4) ==
                            0x05060708 &&
                        ref_phys_read(h, frame_of(h, upper_entry), 4) ==
                            0x01020304);
}

int main(void) {
  static const boundary_case_t cases[] = {
      /* sv39: top of the lower half, bottom of the upper half, the wrap */
      {"sv39 s top of lower half", 3, PRV_S, 0x3ffffffffcull, 8, 1, 1, 2},
      {"sv39 u top of lower half", 3, PRV_U, 0x3ffffffffeull, 4, 1, 1, 2},
      {"sv39 s bottom of upper half", 3, PRV_S, 0xffffffbffffffffcull, 8, 1, 1, 1},
      {"sv39 u bottom of upper half", 3, PRV_U, 0xffffffbfffffffffull, 2, 1, 1, 1},
      {"sv39 s wrap to zero", 3, PRV_S, 0xfffffffffffffffcull, 8, 1, 1, 0},
      {"sv39 u wrap to zero", 3, PRV_U, 0xfffffffffffffffaull, 8, 1, 1, 0},
      {"sv39 s wrap into read-only", 3, PRV_S, 0xfffffffffffffffdull, 4, 1, 2, 2},
      {"sv39 s wrap out of read-only", 3, PRV_S, 0xfffffffffffffffeull, 4, 2, 1, 1},
      /* sv48 */
      {"sv48 s top of lower half", 4, PRV_S, 0x7ffffffffffcull, 8, 1, 1, 2},
      {"sv48 u top of lower half", 4, PRV_U, 0x7fffffffffffull, 2, 1, 1, 2},
      {"sv48 s bottom of upper half", 4, PRV_S, 0xffff7ffffffffffcull, 8, 1, 1, 1},
      {"sv48 u bottom of upper half", 4, PRV_U, 0xffff7ffffffffffaull, 8, 1, 1, 1},
      {"sv48 s wrap to zero", 4, PRV_S, 0xfffffffffffffff9ull, 8, 1, 1, 0},
      {"sv48 u wrap to zero", 4, PRV_U, 0xfffffffffffffffeull, 4, 1, 1, 0},
  };
  ref_hart_t *h = &ref_hart;

  for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++) boundary(&cases[i]);

  /* the upper half's 48-bit image is canonical and must stay untouched */
  {
    uint64_t image_entry;
    ref_trap_t trap;
    setup(h, 4, PRV_S);
    map(h, 0x7ffffffffffcull, 4, LEAF);
    image_entry = map(h, 0xffff800000000000ull, 4, LEAF);
    check("sv48 image store faults",
          ref_store(h, 0x7ffffffffffcull, 8, STORED, 0, &trap) != 0 &&
              trap.tval == 0x800000000000ull);
    check("sv48 image untouched",
          ref_phys_read(h, frame_of(h, image_entry), 8) == FILL &&
              !(ref_phys_read(h, image_entry, 8) & PTE_D));
  }

  /* d bits of both pages, or of neither */
  dirty_case("both writable", LEAF, LEAF, 0, 0);
  dirty_case("lower read-only", LEAF & ~PTE_W, LEAF, 1, 0);
  dirty_case("upper read-only", LEAF, LEAF & ~PTE_W, 1, 4);
  dirty_case("upper invalid", LEAF, LEAF & ~PTE_V, 1, 4);
  dirty_case("lower invalid", LEAF & ~PTE_V, LEAF, 1, 0);
  dirty_case("upper of the other privilege", LEAF, LEAF | PTE_U, 1, 4);

  /* a stale pte is never used: the model reads memory on every access */
  {
    uint64_t lower_entry, upper_entry;
    ref_trap_t trap;
    uint64_t value;
    setup(h, 3, PRV_S);
    lower_entry = map(h, 0x40003ffcull, 3, LEAF);
    upper_entry = map(h, 0x40004000ull, 3, LEAF);
    check("stale: load first", ref_load(h, 0x40003ffcull, 8, &value, 0, &trap) == 0);
    ref_phys_write(h, upper_entry, 8, ref_phys_read(h, upper_entry, 8) & ~PTE_W);
    check("stale: store faults",
          ref_store(h, 0x40003ffcull, 8, STORED, 0, &trap) != 0 &&
              trap.cause == CAUSE_STORE_PAGE && trap.tval == 0x40004000ull);
    check("stale: no d bit",
          !(ref_phys_read(h, lower_entry, 8) & PTE_D) &&
              !(ref_phys_read(h, upper_entry, 8) & PTE_D));
  }

  printf("%d passed, %d failed\n", passes, failures);
  return failures != 0;
}
