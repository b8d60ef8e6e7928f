#include "dgf_test.h"

#define LENGTH 3000

enum { IDENT, NUMBER, STRING, OPERATOR, KINDS };

enum { START, IN_IDENT, IN_NUMBER, IN_STRING, IN_ESCAPE };

typedef struct {
  uint32_t count[KINDS];
  uint32_t characters;
} tally_t;

static char text[LENGTH];

static const char alphabet[] = "abcxyz_019 \n\"\\+-*/=<>;(){}";

static int is_letter(char c) { return (c >= 'a' && c <= 'z') || c == '_'; }

static int is_digit(char c) { return c >= '0' && c <= '9'; }

static int is_operator(char c) {
  switch (c) {
    case '+': case '-': case '*': case '/': case '=': case '<': case '>':
    case ';': case '(': case ')': case '{': case '}':
      return 1;
    default:
      return 0;
  }
}

/* the kernel: one character per step through an explicit state machine */
__attribute__((noinline)) static void scan_states(const char *input, int length, tally_t *tally) {
  int state = START;
  for (int k = 0; k < KINDS; k++) tally->count[k] = 0;
  tally->characters = 0;
  for (int i = 0; i < length; i++) {
    char c = input[i];
    switch (state) {
      case IN_IDENT:
        if (is_letter(c) || is_digit(c)) {
          tally->characters++;
          continue;
        }
        state = START;
        break;
      case IN_NUMBER:
        if (is_digit(c)) {
          tally->characters++;
          continue;
        }
        state = START;
        break;
      case IN_STRING:
        tally->characters++;
        if (c == '\\') state = IN_ESCAPE;
        else if (c == '"') state = START;
        continue;
      case IN_ESCAPE:
        tally->characters++;
        state = IN_STRING;
        continue;
      default:
        break;
    }

    if (is_letter(c)) {
      tally->count[IDENT]++;
      tally->characters++;
      state = IN_IDENT;
    } else if (is_digit(c)) {
      tally->count[NUMBER]++;
      tally->characters++;
      state = IN_NUMBER;
    } else if (c == '"') {
      tally->count[STRING]++;
      tally->characters++;
      state = IN_STRING;
    } else if (is_operator(c)) {
      tally->count[OPERATOR]++;
      tally->characters++;
    }
  }
}

/* reference: consume a whole token at a time */
static void scan_tokens(const char *input, int length, tally_t *tally) {
  for (int k = 0; k < KINDS; k++) tally->count[k] = 0;
  tally->characters = 0;
  int i = 0;
  while (i < length) {
    int first = i;
    char c = input[i];
    if (is_letter(c)) {
      while (i < length && (is_letter(input[i]) || is_digit(input[i]))) i++;
      tally->count[IDENT]++;
    } else if (is_digit(c)) {
      while (i < length && is_digit(input[i])) i++;
      tally->count[NUMBER]++;
    } else if (c == '"') {
      i++;
      while (i < length && input[i] != '"') i += (input[i] == '\\') ? 2 : 1;
      if (i < length) i++;
      if (i > length) i = length;
      tally->count[STRING]++;
    } else {
      i++;
      if (is_operator(c)) tally->count[OPERATOR]++;
      else continue;
    }
    tally->characters += (uint32_t)(i - first);
  }
}

static int same(const tally_t *x, const tally_t *y) {
  for (int k = 0; k < KINDS; k++)
    if (x->count[k] != y->count[k]) return 0;
  return x->characters == y->characters;
}

int main(void) {
  uint32_t state = 17;
  for (int i = 0; i < LENGTH; i++) {
    state = state * 1664525u + 1013904223u;
    text[i] = alphabet[(state >> 16) % (sizeof(alphabet) - 1)];
  }

  tally_t cold;
  tally_t warm;
  tally_t expected;
  scan_states(text, LENGTH, &cold);
  dgf_mark_t start = dgf_mark();
  scan_states(text, LENGTH, &warm);
  dgf_perf_since(start);
  scan_tokens(text, LENGTH, &expected);

  if (!same(&cold, &expected)) return 1;
  if (!same(&warm, &expected)) return 2;
  for (int k = 0; k < KINDS; k++)
    if (expected.count[k] == 0) return 3;
  return 0;
}
