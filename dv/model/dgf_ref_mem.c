#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <elf.h>

#include "dgf_ref_priv.h"

#define PTE_V (1ull << 0)
#define PTE_R (1ull << 1)
#define PTE_W (1ull << 2)
#define PTE_X (1ull << 3)
#define PTE_U (1ull << 4)
#define PTE_A (1ull << 6)
#define PTE_D (1ull << 7)
#define PTE_PPN_SHIFT 10
#define PTE_PPN_MASK ((1ull << 44) - 1)
#define PAGE_SIZE 4096ull

#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_A 0x18
#define PMP_TOR 0x08
#define PMP_NAPOT 0x18
#define PMP_L 0x80

int ref_mem_init(ref_hart_t *h) {
  free(h->main_mem);
  free(h->main1_mem);
  h->main_mem = calloc(1, h->main_size);
  h->main1_mem = h->main1_size ? calloc(1, h->main1_size) : NULL;
  memset(h->dev_mem, 0, sizeof h->dev_mem);
  if (!h->main_mem || (h->main1_size && !h->main1_mem)) return -1;
  return 0;
}

int ref_is_main(ref_hart_t *h, uint64_t pa, uint64_t size) {
  if (pa >= h->main_base && pa + size <= h->main_base + h->main_size) return 1;
  if (h->main1_size && pa >= h->main1_base &&
      pa + size <= h->main1_base + h->main1_size)
    return 1;
  return 0;
}

uint8_t *ref_phys_ptr(ref_hart_t *h, uint64_t pa) {
  if (pa >= h->main_base && pa < h->main_base + h->main_size)
    return h->main_mem + (pa - h->main_base);
  if (h->main1_size && pa >= h->main1_base &&
      pa < h->main1_base + h->main1_size)
    return h->main1_mem + (pa - h->main1_base);
  if (pa >= REF_DEV_BASE && pa < REF_DEV_BASE + REF_DEV_SIZE)
    return h->dev_mem + (pa - REF_DEV_BASE);
  return NULL;
}

uint64_t ref_phys_read(ref_hart_t *h, uint64_t pa, int size) {
  uint64_t value = 0;
  for (int i = 0; i < size; i++) {
    uint8_t *byte = ref_phys_ptr(h, pa + i);
    if (byte) value |= (uint64_t)*byte << (8 * i);
  }
  return value;
}

void ref_phys_write(ref_hart_t *h, uint64_t pa, int size, uint64_t value) {
  for (int i = 0; i < size; i++) {
    uint8_t *byte = ref_phys_ptr(h, pa + i);
    if (byte) *byte = (uint8_t)(value >> (8 * i));
  }
  if (pa == REF_TOHOST) {
    h->tohost_written = 1;
    h->tohost_value = value;
  }
}

/* elf loader: PT_LOAD segments at their physical addresses */
int ref_load_elf(ref_hart_t *h, const char *path, uint64_t *entry) {
  FILE *file = fopen(path, "rb");
  Elf64_Ehdr header;
  int status = 0;

  if (!file) return -1;
  if (fread(&header, sizeof header, 1, file) != 1 ||
      memcmp(header.e_ident, ELFMAG, SELFMAG) ||
      header.e_ident[EI_CLASS] != ELFCLASS64 || header.e_machine != EM_RISCV) {
    fclose(file);
    return -1;
  }
  *entry = header.e_entry;

  for (int i = 0; i < header.e_phnum && !status; i++) {
    Elf64_Phdr segment;
    uint8_t *data;

    if (fseek(file, (long)(header.e_phoff + (uint64_t)i * header.e_phentsize),
              SEEK_SET) ||
        fread(&segment, sizeof segment, 1, file) != 1) {
      status = -1;
      break;
    }
    if (segment.p_type != PT_LOAD || segment.p_memsz == 0) continue;
    if (!ref_is_main(h, segment.p_paddr, segment.p_memsz)) {
      fprintf(stderr, "segment at 0x%llx is outside main memory\n",
              (unsigned long long)segment.p_paddr);
      status = -1;
      break;
    }
    data = calloc(1, segment.p_memsz);
    if (!data) {
      status = -1;
      break;
    }
    if (segment.p_filesz &&
        (fseek(file, (long)segment.p_offset, SEEK_SET) ||
         fread(data, segment.p_filesz, 1, file) != 1))
      status = -1;
    for (uint64_t offset = 0; offset < segment.p_memsz && !status; offset++)
      *ref_phys_ptr(h, segment.p_paddr + offset) = data[offset];
    free(data);
  }
  fclose(file);
  return status;
}

/* pmp, with 4 KiB granularity */
static void pmp_range(ref_hart_t *h, int i, uint64_t *low, uint64_t *high) {
  uint8_t cfg = h->pmpcfg[i];
  uint64_t grain_mask = (1ull << (PMP_SHIFT_G)) - 1;

  if ((cfg & PMP_A) == PMP_TOR) {
    *low = i ? (h->pmpaddr[i - 1] & ~grain_mask) << 2 : 0;
    *high = (h->pmpaddr[i] & ~grain_mask) << 2;
  } else {
    uint64_t address = h->pmpaddr[i] | (grain_mask >> 1);
    uint64_t ones = 0;
    while (ones < 64 && ((address >> ones) & 1)) ones++;
    *low = (address & ~((1ull << ones) - 1)) << 2;
    *high = ones >= 61 ? ~0ull : *low + (1ull << (ones + 3));
  }
}

static int pmp_ok(ref_hart_t *h, uint64_t pa, int size, int access, int priv) {
  for (int i = 0; i < PMP_ENTRIES; i++) {
    uint8_t cfg = h->pmpcfg[i];
    uint64_t low, high;
    int any, all;

    if (!(cfg & PMP_A)) continue;
    pmp_range(h, i, &low, &high);
    any = pa < high && pa + size > low;
    all = pa >= low && pa + size <= high;
    if (!any) continue;
    if (!all) return 0;
    if (priv == PRV_M && !(cfg & PMP_L)) return 1;
    if (access == ACC_FETCH) return (cfg & PMP_X) != 0;
    if (access == ACC_LOAD) return (cfg & PMP_R) != 0;
    return (cfg & PMP_W) != 0;
  }
  return priv == PRV_M;
}

static uint64_t access_fault(int access) {
  if (access == ACC_FETCH) return CAUSE_FETCH_ACCESS;
  if (access == ACC_LOAD) return CAUSE_LOAD_ACCESS;
  return CAUSE_STORE_ACCESS;
}

static uint64_t page_fault(int access) {
  if (access == ACC_FETCH) return CAUSE_FETCH_PAGE;
  if (access == ACC_LOAD) return CAUSE_LOAD_PAGE;
  return CAUSE_STORE_PAGE;
}

static int fail(ref_trap_t *t, uint64_t cause, uint64_t tval) {
  t->cause = cause;
  t->tval = tval;
  return -1;
}

static int effective_priv(ref_hart_t *h, int access) {
  if (access != ACC_FETCH && (h->mstatus & MSTATUS_MPRV))
    return (int)((h->mstatus & MSTATUS_MPP) >> 11);
  return h->priv;
}

/* a/d bits that a leaf pte still needs */
typedef struct {
  uint64_t pte_addr;
  uint64_t bits;
} pte_update_t;

/*
 * Virtual to physical; the caller checks pma and pmp of the result. The a/d
 * update is only recorded, so that an access split over two pages sets the
 * bits of neither page until both parts have passed every check.
 */
static int translate(ref_hart_t *h, uint64_t va, int access, uint64_t *pa,
                     pte_update_t *update, ref_trap_t *t) {
  int priv = effective_priv(h, access);
  uint64_t mode = h->satp >> 60;
  int levels, va_bits;
  uint64_t ppn;

  update->bits = 0;
  if (priv == PRV_M || mode == 0) {
    if (va >= REF_PA_LIMIT) return fail(t, access_fault(access), va);
    *pa = va;
    return 0;
  }

  levels = mode == 8 ? 3 : 4;
  va_bits = 12 + 9 * levels;
  if ((uint64_t)(((int64_t)(va << (64 - va_bits))) >> (64 - va_bits)) != va)
    return fail(t, page_fault(access), va);

  ppn = h->satp & PTE_PPN_MASK;
  for (int level = levels - 1; level >= 0; level--) {
    uint64_t index = (va >> (12 + 9 * level)) & 511;
    uint64_t pte_addr = ppn * PAGE_SIZE + index * 8;
    uint64_t pte;

    /* implicit page-table reads are checked at S level */
    if (pte_addr >= REF_PA_LIMIT || !ref_is_main(h, pte_addr, 8) ||
        !pmp_ok(h, pte_addr, 8, ACC_LOAD, PRV_S))
      return fail(t, access_fault(access), va);
    pte = ref_phys_read(h, pte_addr, 8);

    if (!(pte & PTE_V) || (!(pte & PTE_R) && (pte & PTE_W)) || (pte >> 54))
      return fail(t, page_fault(access), va);

    if (!(pte & (PTE_R | PTE_X))) {
      if (pte & (PTE_D | PTE_A | PTE_U)) return fail(t, page_fault(access), va);
      ppn = (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK;
      continue;
    }

    if (priv == PRV_U && !(pte & PTE_U)) return fail(t, page_fault(access), va);
    if (priv == PRV_S && (pte & PTE_U) &&
        (access == ACC_FETCH || !(h->mstatus & MSTATUS_SUM)))
      return fail(t, page_fault(access), va);
    if (access == ACC_FETCH && !(pte & PTE_X))
      return fail(t, page_fault(access), va);
    if (access == ACC_LOAD && !(pte & PTE_R) &&
        !((h->mstatus & MSTATUS_MXR) && (pte & PTE_X)))
      return fail(t, page_fault(access), va);
    if (access == ACC_STORE && !(pte & PTE_W))
      return fail(t, page_fault(access), va);

    {
      uint64_t leaf_ppn = (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK;
      uint64_t low_mask = (1ull << (9 * level)) - 1;
      uint64_t needed = PTE_A | (access == ACC_STORE ? PTE_D : 0);

      if (leaf_ppn & low_mask) return fail(t, page_fault(access), va);

      /* hardware a/d update */
      if ((pte & needed) != needed) {
        if (!(h->menvcfg & MENVCFG_ADUE)) return fail(t, page_fault(access), va);
        if (!pmp_ok(h, pte_addr, 8, ACC_STORE, PRV_S))
          return fail(t, access_fault(access), va);
        update->pte_addr = pte_addr;
        update->bits = needed;
      }

      *pa = ((leaf_ppn & ~low_mask) << 12) |
            (va & ((1ull << (12 + 9 * level)) - 1));
      if (*pa >= REF_PA_LIMIT) return fail(t, access_fault(access), va);
      return 0;
    }
  }
  return fail(t, page_fault(access), va);
}

/* written as one atomic pte store, once the whole access has passed */
static void apply_update(ref_hart_t *h, const pte_update_t *update) {
  if (update->bits)
    ref_phys_write(h, update->pte_addr, 8,
                   ref_phys_read(h, update->pte_addr, 8) | update->bits);
}

/* translate one part of an access that stays inside a page and check it */
static int check_part(ref_hart_t *h, uint64_t va, int size, int access,
                      int misaligned, int atomic, uint64_t *pa,
                      pte_update_t *update, ref_trap_t *t) {
  if (translate(h, va, access, pa, update, t)) return -1;
  if (*pa + size > REF_PA_LIMIT) return fail(t, access_fault(access), va);
  if (!pmp_ok(h, *pa, size, access, effective_priv(h, access)))
    return fail(t, access_fault(access), va);
  if (!ref_is_main(h, *pa, size) && (misaligned || atomic || access == ACC_FETCH))
    return fail(t, access_fault(access), va);
  return 0;
}

int ref_fetch16(ref_hart_t *h, uint64_t va, uint16_t *parcel, ref_trap_t *t) {
  uint64_t pa;
  pte_update_t update;
  if (check_part(h, va, 2, ACC_FETCH, 0, 0, &pa, &update, t)) return -1;
  apply_update(h, &update);
  *parcel = (uint16_t)ref_phys_read(h, pa, 2);
  return 0;
}

/*
 * A misaligned access in main memory is split at the page boundary and each
 * part is translated and checked. The second part's address is the full
 * 64-bit sum, so it is checked against the canonical range of the mode on
 * its own and may wrap to zero. When a part faults, the whole access takes
 * the fault, no pte is updated, and xtval holds the lowest address of the
 * faulting part: the access address for the first part, the first byte of
 * the next page for the second.
 */
static int access_split(ref_hart_t *h, uint64_t va, int size, int access,
                        int atomic, uint64_t pa[2], int part_size[2],
                        ref_trap_t *t) {
  int misaligned = (va & (uint64_t)(size - 1)) != 0;
  uint64_t offset = va & (PAGE_SIZE - 1);
  pte_update_t update[2] = {{0, 0}, {0, 0}};

  if (misaligned && atomic) {
    uint64_t cause = access == ACC_LOAD ? CAUSE_LOAD_MISALIGNED
                                         : CAUSE_STORE_MISALIGNED;
    return fail(t, cause, va);
  }
  part_size[0] = size;
  part_size[1] = 0;
  if (offset + (uint64_t)size > PAGE_SIZE) {
    part_size[0] = (int)(PAGE_SIZE - offset);
    part_size[1] = size - part_size[0];
  }
  if (check_part(h, va, part_size[0], access, misaligned, atomic, &pa[0],
                 &update[0], t))
    return -1;
  if (part_size[1] &&
      check_part(h, va + (uint64_t)part_size[0], part_size[1], access,
                 misaligned, atomic, &pa[1], &update[1], t))
    return -1;
  apply_update(h, &update[0]);
  apply_update(h, &update[1]);
  return 0;
}

int ref_load(ref_hart_t *h, uint64_t va, int size, uint64_t *value, int atomic,
             ref_trap_t *t) {
  uint64_t pa[2];
  int part_size[2];

  if (access_split(h, va, size, ACC_LOAD, atomic, pa, part_size, t)) return -1;
  *value = ref_phys_read(h, pa[0], part_size[0]);
  if (part_size[1])
    *value |= ref_phys_read(h, pa[1], part_size[1]) << (8 * part_size[0]);
  if (!ref_is_main(h, pa[0], part_size[0])) h->log.io_load = 1;
  if (h->log.n_load < 4) h->log.load_addr[h->log.n_load++] = va;
  return 0;
}

int ref_store(ref_hart_t *h, uint64_t va, int size, uint64_t value, int atomic,
              ref_trap_t *t) {
  uint64_t pa[2];
  int part_size[2];

  if (access_split(h, va, size, ACC_STORE, atomic, pa, part_size, t)) return -1;
  ref_phys_write(h, pa[0], part_size[0], value);
  if (part_size[1])
    ref_phys_write(h, pa[1], part_size[1], value >> (8 * part_size[0]));
  if (size < 8) value &= (1ull << (8 * size)) - 1;
  if (h->log.n_store < 4) {
    int n = h->log.n_store++;
    h->log.store_addr[n] = va;
    h->log.store_data[n] = value;
    h->log.store_size[n] = size;
    h->log.store_paddr[n] = pa[0];
  }
  return 0;
}

/* lr, sc and amo: naturally aligned, main memory only */
int ref_amo_translate(ref_hart_t *h, uint64_t va, int size, int is_lr,
                      uint64_t *pa, ref_trap_t *t) {
  uint64_t parts[2];
  int part_size[2];
  if (access_split(h, va, size, is_lr ? ACC_LOAD : ACC_STORE, 1, parts,
                   part_size, t))
    return -1;
  *pa = parts[0];
  return 0;
}
