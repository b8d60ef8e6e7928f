#include <stdio.h>
#include <string.h>
#include <inttypes.h>

#include "dgf_ref_fp.h"

/*
 * Reads lines of "op fmt rm a b c" (fmt s or d, operands in hex) and prints
 * "result flags" in hex for each, using the model's own FP routines.
 */

static uint64_t run(const char *op, int dbl, int rm, uint64_t a, uint64_t b,
                    uint64_t c, int *flags, int *ok) {
  *ok = 1;
  if (!strcmp(op, "add")) return fp_add(dbl, a, b, rm, flags);
  if (!strcmp(op, "sub")) return fp_sub(dbl, a, b, rm, flags);
  if (!strcmp(op, "mul")) return fp_mul(dbl, a, b, rm, flags);
  if (!strcmp(op, "div")) return fp_div(dbl, a, b, rm, flags);
  if (!strcmp(op, "sqrt")) return fp_sqrt(dbl, a, rm, flags);
  if (!strcmp(op, "fma")) return fp_fma(dbl, a, b, c, rm, flags);
  if (!strcmp(op, "min")) return fp_min(dbl, a, b, flags);
  if (!strcmp(op, "max")) return fp_max(dbl, a, b, flags);
  if (!strcmp(op, "eq")) return (uint64_t)fp_eq(dbl, a, b, flags);
  if (!strcmp(op, "lt")) return (uint64_t)fp_lt(dbl, a, b, flags);
  if (!strcmp(op, "le")) return (uint64_t)fp_le(dbl, a, b, flags);
  if (!strcmp(op, "class")) return fp_class(dbl, a);
  if (!strcmp(op, "f2i.w")) return fp_to_int(dbl, a, 0, 1, rm, flags);
  if (!strcmp(op, "f2i.wu")) return fp_to_int(dbl, a, 0, 0, rm, flags);
  if (!strcmp(op, "f2i.l")) return fp_to_int(dbl, a, 1, 1, rm, flags);
  if (!strcmp(op, "f2i.lu")) return fp_to_int(dbl, a, 1, 0, rm, flags);
  if (!strcmp(op, "i2f.w")) return fp_from_int(dbl, a, 0, 1, rm, flags);
  if (!strcmp(op, "i2f.wu")) return fp_from_int(dbl, a, 0, 0, rm, flags);
  if (!strcmp(op, "i2f.l")) return fp_from_int(dbl, a, 1, 1, rm, flags);
  if (!strcmp(op, "i2f.lu")) return fp_from_int(dbl, a, 1, 0, rm, flags);
  if (!strcmp(op, "d2s")) return fp_d_to_s(a, rm, flags);
  if (!strcmp(op, "s2d")) return fp_s_to_d(a, flags);
  *ok = 0;
  return 0;
}

int main(void) {
  char line[256];
  char op[32];
  char format[8];
  int rm;
  uint64_t a, b, c;
  int errors = 0;

  while (fgets(line, sizeof line, stdin)) {
    int flags = 0;
    int ok;
    uint64_t result;

    if (sscanf(line, "%31s %7s %d %" SCNx64 " %" SCNx64 " %" SCNx64, op,
               format, &rm, &a, &b, &c) != 6) {
      printf("error unparsed\n");
      errors++;
      continue;
    }
    result = run(op, format[0] == 'd', rm, a, b, c, &flags, &ok);
    if (!ok) {
      printf("error unknown-op\n");
      errors++;
      continue;
    }
    printf("%" PRIx64 " %x\n", result, flags);
  }
  return errors ? 1 : 0;
}
