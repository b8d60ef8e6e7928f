#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

int dgf_tb_mem_load_hex(const char *path);
int dgf_tb_mem_load_elf(const char *path);
void dgf_tb_mem_clear(void);
uint64_t dgf_tb_mem_read64(uint64_t addr);
void dgf_tb_mem_write64(uint64_t addr, uint64_t data, uint8_t strobe);

#ifdef __cplusplus
}
#endif

/* sparse 40-bit space of 4 KiB pages, allocated on first write */
#define PAGE_BITS 12
#define PAGE_SIZE (1u << PAGE_BITS)
#define LEAF_BITS 14
#define ROOT_BITS (40 - PAGE_BITS - LEAF_BITS)

static uint8_t **root[1u << ROOT_BITS];

static uint8_t *page_of(uint64_t addr, int create) {
  uint64_t page = (addr & ((1ull << 40) - 1)) >> PAGE_BITS;
  uint64_t top = page >> LEAF_BITS;
  uint64_t leaf = page & ((1u << LEAF_BITS) - 1);
  if (!root[top]) {
    if (!create) return NULL;
    root[top] = (uint8_t **)calloc(1u << LEAF_BITS, sizeof(uint8_t *));
    if (!root[top]) abort();
  }
  if (!root[top][leaf]) {
    if (!create) return NULL;
    root[top][leaf] = (uint8_t *)calloc(PAGE_SIZE, 1);
    if (!root[top][leaf]) abort();
  }
  return root[top][leaf];
}

static void put_byte(uint64_t addr, uint8_t value) {
  page_of(addr, 1)[addr & (PAGE_SIZE - 1)] = value;
}

void dgf_tb_mem_clear(void) {
  for (uint64_t top = 0; top < (1u << ROOT_BITS); top++) {
    if (!root[top]) continue;
    for (uint64_t leaf = 0; leaf < (1u << LEAF_BITS); leaf++) free(root[top][leaf]);
    free(root[top]);
    root[top] = NULL;
  }
}

uint64_t dgf_tb_mem_read64(uint64_t addr) {
  const uint8_t *page = page_of(addr, 0);
  uint64_t value = 0;
  if (!page) return 0;
  addr &= (PAGE_SIZE - 1) & ~7u;
  for (int i = 7; i >= 0; i--) value = (value << 8) | page[addr + i];
  return value;
}

void dgf_tb_mem_write64(uint64_t addr, uint64_t data, uint8_t strobe) {
  addr &= ~7ull;
  for (int i = 0; i < 8; i++) {
    if (strobe & (1u << i)) put_byte(addr + i, (uint8_t)(data >> (8 * i)));
  }
}

/* objcopy -O verilog: "@address" lines and bytes in hex */
int dgf_tb_mem_load_hex(const char *path) {
  FILE *file = fopen(path, "r");
  char token[64];
  uint64_t addr = 0;
  long count = 0;
  if (!file) {
    fprintf(stderr, "tb: cannot open %s\n", path);
    return -1;
  }
  while (fscanf(file, "%63s", token) == 1) {
    char *end;
    if (token[0] == '@') {
      addr = strtoull(token + 1, &end, 16);
      if (*end != '\0') goto bad;
      continue;
    }
    if (strlen(token) != 2) goto bad;
    unsigned long byte = strtoul(token, &end, 16);
    if (*end != '\0') goto bad;
    put_byte(addr++, (uint8_t)byte);
    count++;
  }
  fclose(file);
  return count > 0 ? 0 : -1;
bad:
  fprintf(stderr, "tb: %s: cannot parse '%s' (only byte-wide data is read)\n", path, token);
  fclose(file);
  return -1;
}

/* loadable segments of a little-endian ELF64, placed at their physical address */
static uint64_t get_le(const uint8_t *bytes, int size) {
  uint64_t value = 0;
  for (int i = size - 1; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

int dgf_tb_mem_load_elf(const char *path) {
  FILE *file = fopen(path, "rb");
  uint8_t header[64];
  int status = -1;
  if (!file) {
    fprintf(stderr, "tb: cannot open %s\n", path);
    return -1;
  }
  if (fread(header, 1, sizeof header, file) != sizeof header ||
      memcmp(header, "\177ELF", 4) != 0 || header[4] != 2 || header[5] != 1) {
    fprintf(stderr, "tb: %s is not a little-endian ELF64 file\n", path);
    goto done;
  }
  {
    uint64_t phoff = get_le(header + 32, 8);
    unsigned phentsize = (unsigned)get_le(header + 54, 2);
    unsigned phnum = (unsigned)get_le(header + 56, 2);
    for (unsigned i = 0; i < phnum; i++) {
      uint8_t entry[56];
      if (phentsize < sizeof entry || fseek(file, (long)(phoff + (uint64_t)i * phentsize), SEEK_SET) != 0 ||
          fread(entry, 1, sizeof entry, file) != sizeof entry) {
        fprintf(stderr, "tb: %s: bad program header\n", path);
        goto done;
      }
      if (get_le(entry, 4) != 1) continue; /* PT_LOAD */
      uint64_t offset = get_le(entry + 8, 8);
      uint64_t paddr = get_le(entry + 24, 8);
      uint64_t filesz = get_le(entry + 32, 8);
      uint64_t memsz = get_le(entry + 40, 8);
      if (fseek(file, (long)offset, SEEK_SET) != 0) goto done;
      for (uint64_t j = 0; j < filesz; j++) {
        int byte = fgetc(file);
        if (byte == EOF) {
          fprintf(stderr, "tb: %s: segment runs past the end of the file\n", path);
          goto done;
        }
        put_byte(paddr + j, (uint8_t)byte);
      }
      for (uint64_t j = filesz; j < memsz; j++) put_byte(paddr + j, 0);
    }
    status = 0;
  }
done:
  fclose(file);
  return status;
}
