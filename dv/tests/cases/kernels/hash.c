#include "dgf_test.h"

#define SLOTS 1024
#define KEY_RANGE 2048
#define INSERTS 700
#define EMPTY 0xffffffffu

typedef struct {
  uint32_t key;
  uint32_t count;
} slot_t;

static slot_t table[SLOTS];
static uint32_t keys[INSERTS];
static uint8_t direct[KEY_RANGE];

static uint32_t slot_of(uint32_t key) { return (key * 2654435761u) >> 22; }

__attribute__((noinline)) static void insert_all(void) {
  for (int i = 0; i < SLOTS; i++) {
    table[i].key = EMPTY;
    table[i].count = 0;
  }
  for (int i = 0; i < INSERTS; i++) {
    uint32_t key = keys[i];
    uint32_t slot = slot_of(key);
    while (table[slot].key != EMPTY && table[slot].key != key) slot = (slot + 1) & (SLOTS - 1);
    table[slot].key = key;
    table[slot].count++;
  }
}

__attribute__((noinline)) static uint32_t lookup(uint32_t key) {
  uint32_t slot = slot_of(key);
  while (table[slot].key != EMPTY) {
    if (table[slot].key == key) return table[slot].count;
    slot = (slot + 1) & (SLOTS - 1);
  }
  return 0;
}

__attribute__((noinline)) static uint64_t lookup_all(void) {
  uint64_t signature = 0;
  for (uint32_t key = 0; key < KEY_RANGE; key++) signature = signature * 3 + lookup(key);
  return signature;
}

int main(void) {
  uint32_t state = 13;
  for (int i = 0; i < INSERTS; i++) {
    state = state * 1664525u + 1013904223u;
    keys[i] = (state >> 12) % KEY_RANGE;
  }

  /* reference: a directly indexed count of every key */
  uint64_t expected = 0;
  for (int i = 0; i < INSERTS; i++) direct[keys[i]]++;
  for (int key = 0; key < KEY_RANGE; key++) expected = expected * 3 + direct[key];

  insert_all();
  uint64_t cold = lookup_all();
  dgf_mark_t start = dgf_mark();
  insert_all();
  uint64_t warm = lookup_all();
  dgf_perf_since(start);

  if (cold != expected) return 1;
  if (warm != expected) return 2;

  int used = 0;
  int distinct = 0;
  for (int i = 0; i < SLOTS; i++) used += table[i].key != EMPTY;
  for (int key = 0; key < KEY_RANGE; key++) distinct += direct[key] != 0;
  if (used != distinct) return 3;
  return 0;
}
