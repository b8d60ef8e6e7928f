#include "dgf_test.h"

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" : : "r"(value))
#define CSR_READ(csr)                                  \
  ({                                                   \
    uint64_t value_;                                   \
    __asm__ volatile("csrr %0, " #csr : "=r"(value_)); \
    value_;                                            \
  })

#define EVENT_INDIRECT_HIT 10
#define EVENT_INDIRECT_JUMP 11

#define ROUNDS 100
#define STACK 16

/* a small stack machine with one byte a bytecode */
enum {
  OP_PUSH,
  OP_ADD,
  OP_SUB,
  OP_XOR,
  OP_SHL,
  OP_DUP,
  OP_SWAP,
  OP_DROP,
  OP_MUL3,
  OP_STORE,
  OP_LOAD,
  OP_LOOP,
  OP_HALT
};

/* seven rounds of a mixing step, with the round count kept in the counter */
static const uint8_t program[] = {OP_PUSH, 7,       OP_STORE, OP_DUP,  OP_SHL,  OP_XOR, OP_LOAD,
                                  OP_ADD,  OP_PUSH, 5,        OP_SUB,  OP_MUL3, OP_DUP, OP_PUSH,
                                  2,       OP_XOR,  OP_SWAP,  OP_DROP, OP_LOOP, 3,      OP_HALT};

__attribute__((noinline)) static uint64_t run(const uint8_t *code, uint64_t seed) {
  uint64_t stack[STACK];
  uint64_t counter = 0;
  int top = 0;
  int pc = 0;
  stack[0] = seed;
  for (;;) {
    uint8_t op = code[pc++];
    switch (op) {
      case OP_PUSH:
        stack[++top] = code[pc++];
        break;
      case OP_ADD:
        top--;
        stack[top] += stack[top + 1];
        break;
      case OP_SUB:
        top--;
        stack[top] -= stack[top + 1];
        break;
      case OP_XOR:
        top--;
        stack[top] ^= stack[top + 1];
        break;
      case OP_SHL:
        stack[top] <<= 1;
        break;
      case OP_DUP:
        stack[top + 1] = stack[top];
        top++;
        break;
      case OP_SWAP: {
        uint64_t t = stack[top];
        stack[top] = stack[top - 1];
        stack[top - 1] = t;
        break;
      }
      case OP_DROP:
        top--;
        break;
      case OP_MUL3:
        stack[top] *= 3;
        break;
      case OP_STORE:
        counter = stack[top--];
        break;
      case OP_LOAD:
        stack[++top] = counter;
        break;
      case OP_LOOP:
        if (--counter != 0) pc = code[pc];
        else pc++;
        break;
      case OP_HALT:
        return stack[top];
      default:
        return 0;
    }
  }
}

/* the same computation written out */
static uint64_t direct(uint64_t seed) {
  uint64_t a = seed;
  uint64_t counter = 7;
  do {
    a = a ^ (a << 1);
    a = a + counter;
    a = (a - 5) * 3;
    a = a ^ 2;
  } while (--counter != 0);
  return a;
}

int main(void) {
  uint64_t cold = 0;
  uint64_t warm = 0;
  uint64_t expected = 0;
  for (int r = 0; r < ROUNDS / 4; r++) cold += run(program, r);

  CSR_WRITE(mhpmevent3, EVENT_INDIRECT_HIT);
  CSR_WRITE(mhpmevent4, EVENT_INDIRECT_JUMP);
  CSR_WRITE(mhpmcounter3, 0);
  CSR_WRITE(mhpmcounter4, 0);
  CSR_WRITE(mcountinhibit, 0);
  dgf_mark_t start = dgf_mark();
  for (int r = 0; r < ROUNDS; r++) warm += run(program, r);
  dgf_perf_since(start);
  uint64_t hits = CSR_READ(mhpmcounter3);
  uint64_t jumps = CSR_READ(mhpmcounter4);
  DGF_REG64(DGF_PERF) = hits;
  DGF_REG64(DGF_PERF) = jumps;

  for (int r = 0; r < ROUNDS; r++) expected += direct(r);
  uint64_t expected_cold = 0;
  for (int r = 0; r < ROUNDS / 4; r++) expected_cold += direct(r);
  if (cold != expected_cold) return 1;
  if (warm != expected) return 2;
  if (jumps == 0 || hits > jumps) return 3;
  return 0;
}
