#include "dgf_test.h"

#define COUNT 1000
#define WALKS 4

typedef struct node {
  struct node *next;
  uint64_t value;
  uint64_t padding[2];
} node_t;

static node_t nodes[COUNT];
static uint16_t order[COUNT];

/* link the nodes in a shuffled order */
static node_t *build(uint32_t seed) {
  for (int i = 0; i < COUNT; i++) order[i] = (uint16_t)i;
  for (int i = COUNT - 1; i > 0; i--) {
    seed = seed * 1664525u + 1013904223u;
    int j = (int)((seed >> 8) % (uint32_t)(i + 1));
    uint16_t swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (int i = 0; i < COUNT; i++) {
    seed = seed * 1664525u + 1013904223u;
    node_t *node = &nodes[order[i]];
    node->value = seed;
    node->next = (i + 1 < COUNT) ? &nodes[order[i + 1]] : 0;
  }
  return &nodes[order[0]];
}

__attribute__((noinline)) static uint64_t walk(const node_t *head, uint64_t *count) {
  uint64_t hash = 0;
  uint64_t seen = 0;
  for (int pass = 0; pass < WALKS; pass++)
    for (const node_t *node = head; node; node = node->next) {
      hash = hash * 31 + node->value;
      seen++;
    }
  *count = seen;
  return hash;
}

/* the same hash from the order array, without following pointers */
static uint64_t expected_hash(void) {
  uint64_t hash = 0;
  for (int pass = 0; pass < WALKS; pass++)
    for (int i = 0; i < COUNT; i++) hash = hash * 31 + nodes[order[i]].value;
  return hash;
}

int main(void) {
  uint64_t count;
  node_t *head = build(5);
  if (walk(head, &count) != expected_hash()) return 1;
  if (count != COUNT * WALKS) return 2;

  head = build(6);
  dgf_mark_t start = dgf_mark();
  uint64_t hash = walk(head, &count);
  dgf_perf_since(start);
  if (hash != expected_hash()) return 3;
  if (count != COUNT * WALKS) return 4;
  return 0;
}
