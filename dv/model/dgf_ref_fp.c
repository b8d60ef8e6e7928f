#include "dgf_ref_fp.h"

#include <fenv.h>
#include <math.h>
#include <string.h>

/*
 * Finite nonzero operands are computed once in x87 extended precision
 * (64-bit significand) with round toward zero, and the inexact flag is folded
 * into the last bit (round to odd). Rounding that value once more to binary32
 * or binary64 in round_pack gives the correctly rounded result in every mode,
 * because 64 >= 53 + 2. NaNs, infinities and zeros never reach the host unit.
 */

typedef struct {
  int precision;
  int bias;
  int exp_bits;
  uint64_t quiet_nan;
} fp_format_t;

static const fp_format_t format_single = {24, 127, 8, 0x7fc00000ull};
static const fp_format_t format_double = {53, 1023, 11, 0x7ff8000000000000ull};

enum { OP_ADD, OP_MUL, OP_DIV, OP_SQRT, OP_FMA };

static const fp_format_t *fmt(int dbl) {
  return dbl ? &format_double : &format_single;
}

static uint64_t sign_mask(const fp_format_t *f) {
  return 1ull << (f->precision - 1 + f->exp_bits);
}

static uint64_t frac_mask(const fp_format_t *f) {
  return (1ull << (f->precision - 1)) - 1;
}

static uint64_t exp_field(const fp_format_t *f, uint64_t a) {
  return (a >> (f->precision - 1)) & ((1ull << f->exp_bits) - 1);
}

static int is_sign(const fp_format_t *f, uint64_t a) {
  return (a & sign_mask(f)) != 0;
}

static int is_nan(const fp_format_t *f, uint64_t a) {
  return exp_field(f, a) == (1ull << f->exp_bits) - 1 && (a & frac_mask(f));
}

static int is_snan(const fp_format_t *f, uint64_t a) {
  return is_nan(f, a) && !(a & (1ull << (f->precision - 2)));
}

static int is_inf(const fp_format_t *f, uint64_t a) {
  return exp_field(f, a) == (1ull << f->exp_bits) - 1 && !(a & frac_mask(f));
}

static int is_zero(const fp_format_t *f, uint64_t a) {
  return (a & ~sign_mask(f)) == 0;
}

static uint64_t inf_of(const fp_format_t *f, int sign) {
  uint64_t bits = ((1ull << f->exp_bits) - 1) << (f->precision - 1);
  return sign ? bits | sign_mask(f) : bits;
}

static uint64_t zero_of(const fp_format_t *f, int sign) {
  return sign ? sign_mask(f) : 0;
}

static long double to_extended(const fp_format_t *f, uint64_t a) {
  if (f == &format_double) {
    double d;
    memcpy(&d, &a, sizeof d);
    return (long double)d;
  }
  uint32_t word = (uint32_t)a;
  float s;
  memcpy(&s, &word, sizeof s);
  return (long double)s;
}

static uint64_t round_bits(uint64_t mant, int shift, int sign, int rm,
                           int *inexact) {
  uint64_t kept, rest, half;
  int above, at_half;

  if (shift == 0) {
    *inexact = 0;
    return mant;
  }
  if (shift > 64) {
    kept = 0;
    *inexact = mant != 0;
    above = 0;
    at_half = 0;
  } else {
    kept = shift == 64 ? 0 : mant >> shift;
    rest = shift == 64 ? mant : mant & ((1ull << shift) - 1);
    half = 1ull << (shift - 1);
    *inexact = rest != 0;
    above = rest > half;
    at_half = rest == half;
  }

  switch (rm) {
    case RM_RNE:
      return kept + (above || (at_half && (kept & 1)));
    case RM_RTZ:
      return kept;
    case RM_RDN:
      return kept + (*inexact && sign);
    case RM_RUP:
      return kept + (*inexact && !sign);
    default:
      return kept + (above || at_half);
  }
}

/* magnitude is finite and nonzero; sticky marks a value already truncated */
static uint64_t round_pack(const fp_format_t *f, int sign, long double magnitude,
                           int sticky, int rm, int *flags) {
  int exponent;
  long double fraction = frexpl(magnitude, &exponent);
  uint64_t mant = (uint64_t)ldexpl(fraction, 64);
  int unbiased = exponent - 1;
  int emin = 1 - f->bias;
  int shift = 64 - f->precision;
  int tiny = 0;
  int inexact;
  uint64_t rounded, bits;

  if (sticky) mant |= 1;

  /* tininess is detected after rounding */
  if (unbiased < emin) {
    tiny = 1;
    if (unbiased == emin - 1) {
      int unused;
      if (round_bits(mant, shift, sign, rm, &unused) >> f->precision) tiny = 0;
    }
    shift += emin - unbiased;
  }

  rounded = round_bits(mant, shift, sign, rm, &inexact);
  if (unbiased >= emin) {
    if (rounded >> f->precision) {
      rounded >>= 1;
      unbiased++;
    }
    if (unbiased > f->bias) {
      int to_max = rm == RM_RTZ || (rm == RM_RDN && !sign) ||
                   (rm == RM_RUP && sign);
      *flags |= FF_OF | FF_NX;
      if (to_max) return (inf_of(f, sign) - 1);
      return inf_of(f, sign);
    }
    bits = ((uint64_t)(unbiased + f->bias) << (f->precision - 1)) |
           (rounded & frac_mask(f));
  } else {
    bits = rounded;
  }

  if (inexact) *flags |= FF_NX;
  if (tiny && inexact) *flags |= FF_UF;
  return sign ? bits | sign_mask(f) : bits;
}

static long double host_op(int op, long double a, long double b, long double c,
                           int *inexact) {
  volatile long double left = a;
  volatile long double right = b;
  volatile long double addend = c;
  volatile long double result = 0;
  int saved = fegetround();

  fesetround(FE_TOWARDZERO);
  feclearexcept(FE_ALL_EXCEPT);
  switch (op) {
    case OP_ADD:
      result = left + right;
      break;
    case OP_MUL:
      result = left * right;
      break;
    case OP_DIV:
      result = left / right;
      break;
    case OP_SQRT:
      result = sqrtl(left);
      break;
    default:
      result = fmal(left, right, addend);
      break;
  }
  *inexact = fetestexcept(FE_INEXACT) != 0;
  fesetround(saved);
  return result;
}

/* exact cancellation gives +0, or -0 when rounding down */
static uint64_t finish(const fp_format_t *f, long double r, int inexact, int rm,
                       int *flags) {
  if (r == 0 && !inexact) return zero_of(f, rm == RM_RDN);
  return round_pack(f, signbit(r) != 0, fabsl(r), inexact, rm, flags);
}

static uint64_t nan_result(const fp_format_t *f, uint64_t a, uint64_t b,
                           int *flags) {
  if (is_snan(f, a) || is_snan(f, b)) *flags |= FF_NV;
  return f->quiet_nan;
}

uint64_t fp_add(int dbl, uint64_t a, uint64_t b, int rm, int *flags) {
  const fp_format_t *f = fmt(dbl);
  int inexact;
  long double r;

  if (is_nan(f, a) || is_nan(f, b)) return nan_result(f, a, b, flags);
  if (is_inf(f, a) && is_inf(f, b) && is_sign(f, a) != is_sign(f, b)) {
    *flags |= FF_NV;
    return f->quiet_nan;
  }
  if (is_inf(f, a)) return a;
  if (is_inf(f, b)) return b;
  if (is_zero(f, a) && is_zero(f, b)) {
    if (is_sign(f, a) == is_sign(f, b)) return a;
    return zero_of(f, rm == RM_RDN);
  }
  if (is_zero(f, a)) return b;
  if (is_zero(f, b)) return a;

  r = host_op(OP_ADD, to_extended(f, a), to_extended(f, b), 0, &inexact);
  return finish(f, r, inexact, rm, flags);
}

uint64_t fp_sub(int dbl, uint64_t a, uint64_t b, int rm, int *flags) {
  const fp_format_t *f = fmt(dbl);
  if (is_nan(f, b)) return nan_result(f, a, b, flags);
  return fp_add(dbl, a, b ^ sign_mask(f), rm, flags);
}

uint64_t fp_mul(int dbl, uint64_t a, uint64_t b, int rm, int *flags) {
  const fp_format_t *f = fmt(dbl);
  int sign = is_sign(f, a) ^ is_sign(f, b);
  int inexact;
  long double r;

  if (is_nan(f, a) || is_nan(f, b)) return nan_result(f, a, b, flags);
  if ((is_inf(f, a) && is_zero(f, b)) || (is_zero(f, a) && is_inf(f, b))) {
    *flags |= FF_NV;
    return f->quiet_nan;
  }
  if (is_inf(f, a) || is_inf(f, b)) return inf_of(f, sign);
  if (is_zero(f, a) || is_zero(f, b)) return zero_of(f, sign);

  r = host_op(OP_MUL, to_extended(f, a), to_extended(f, b), 0, &inexact);
  return round_pack(f, sign, fabsl(r), inexact, rm, flags);
}

uint64_t fp_div(int dbl, uint64_t a, uint64_t b, int rm, int *flags) {
  const fp_format_t *f = fmt(dbl);
  int sign = is_sign(f, a) ^ is_sign(f, b);
  int inexact;
  long double r;

  if (is_nan(f, a) || is_nan(f, b)) return nan_result(f, a, b, flags);
  if ((is_inf(f, a) && is_inf(f, b)) || (is_zero(f, a) && is_zero(f, b))) {
    *flags |= FF_NV;
    return f->quiet_nan;
  }
  if (is_inf(f, a)) return inf_of(f, sign);
  if (is_inf(f, b)) return zero_of(f, sign);
  if (is_zero(f, b)) {
    *flags |= FF_DZ;
    return inf_of(f, sign);
  }
  if (is_zero(f, a)) return zero_of(f, sign);

  r = host_op(OP_DIV, to_extended(f, a), to_extended(f, b), 0, &inexact);
  return round_pack(f, sign, fabsl(r), inexact, rm, flags);
}

uint64_t fp_sqrt(int dbl, uint64_t a, int rm, int *flags) {
  const fp_format_t *f = fmt(dbl);
  int inexact;
  long double r;

  if (is_nan(f, a)) return nan_result(f, a, a, flags);
  if (is_zero(f, a)) return a;
  if (is_sign(f, a)) {
    *flags |= FF_NV;
    return f->quiet_nan;
  }
  if (is_inf(f, a)) return a;

  r = host_op(OP_SQRT, to_extended(f, a), 0, 0, &inexact);
  return round_pack(f, 0, r, inexact, rm, flags);
}

uint64_t fp_fma(int dbl, uint64_t a, uint64_t b, uint64_t c, int rm,
                int *flags) {
  const fp_format_t *f = fmt(dbl);
  int product_sign = is_sign(f, a) ^ is_sign(f, b);
  int invalid_product =
      (is_inf(f, a) && is_zero(f, b)) || (is_zero(f, a) && is_inf(f, b));
  int inexact;
  long double r;

  /* inf * 0 is invalid even when the addend is a quiet NaN */
  if (is_nan(f, a) || is_nan(f, b) || is_nan(f, c)) {
    if (is_snan(f, a) || is_snan(f, b) || is_snan(f, c) || invalid_product)
      *flags |= FF_NV;
    return f->quiet_nan;
  }
  if (invalid_product) {
    *flags |= FF_NV;
    return f->quiet_nan;
  }
  if (is_inf(f, a) || is_inf(f, b)) {
    if (is_inf(f, c) && is_sign(f, c) != product_sign) {
      *flags |= FF_NV;
      return f->quiet_nan;
    }
    return inf_of(f, product_sign);
  }
  if (is_inf(f, c)) return c;
  if (is_zero(f, a) || is_zero(f, b)) {
    if (!is_zero(f, c)) return c;
    if (is_sign(f, c) == product_sign) return zero_of(f, product_sign);
    return zero_of(f, rm == RM_RDN);
  }

  if (dbl) {
    r = host_op(OP_FMA, to_extended(f, a), to_extended(f, b),
                to_extended(f, c), &inexact);
  } else {
    /* a binary32 product is exact in extended precision */
    long double product = to_extended(f, a) * to_extended(f, b);
    r = host_op(OP_ADD, product, to_extended(f, c), 0, &inexact);
  }
  return finish(f, r, inexact, rm, flags);
}

/* ordering of two non-NaN values */
static int less_than(const fp_format_t *f, uint64_t a, uint64_t b) {
  int sa = is_sign(f, a);
  int sb = is_sign(f, b);
  uint64_t ma = a & ~sign_mask(f);
  uint64_t mb = b & ~sign_mask(f);

  if (ma == 0 && mb == 0) return 0;
  if (sa != sb) return sa;
  return sa ? ma > mb : ma < mb;
}

static uint64_t min_max(int dbl, uint64_t a, uint64_t b, int want_max,
                        int *flags) {
  const fp_format_t *f = fmt(dbl);

  if (is_snan(f, a) || is_snan(f, b)) *flags |= FF_NV;
  if (is_nan(f, a) && is_nan(f, b)) return f->quiet_nan;
  if (is_nan(f, a)) return b;
  if (is_nan(f, b)) return a;
  if (is_zero(f, a) && is_zero(f, b)) {
    int negative = is_sign(f, a) && is_sign(f, b);
    if (!want_max) negative = is_sign(f, a) || is_sign(f, b);
    return zero_of(f, negative);
  }
  if (want_max) return less_than(f, a, b) ? b : a;
  return less_than(f, a, b) ? a : b;
}

uint64_t fp_min(int dbl, uint64_t a, uint64_t b, int *flags) {
  return min_max(dbl, a, b, 0, flags);
}

uint64_t fp_max(int dbl, uint64_t a, uint64_t b, int *flags) {
  return min_max(dbl, a, b, 1, flags);
}

int fp_eq(int dbl, uint64_t a, uint64_t b, int *flags) {
  const fp_format_t *f = fmt(dbl);
  if (is_nan(f, a) || is_nan(f, b)) {
    if (is_snan(f, a) || is_snan(f, b)) *flags |= FF_NV;
    return 0;
  }
  if (is_zero(f, a) && is_zero(f, b)) return 1;
  return a == b;
}

int fp_lt(int dbl, uint64_t a, uint64_t b, int *flags) {
  const fp_format_t *f = fmt(dbl);
  if (is_nan(f, a) || is_nan(f, b)) {
    *flags |= FF_NV;
    return 0;
  }
  return less_than(f, a, b);
}

int fp_le(int dbl, uint64_t a, uint64_t b, int *flags) {
  const fp_format_t *f = fmt(dbl);
  if (is_nan(f, a) || is_nan(f, b)) {
    *flags |= FF_NV;
    return 0;
  }
  return !less_than(f, b, a);
}

uint64_t fp_class(int dbl, uint64_t a) {
  const fp_format_t *f = fmt(dbl);
  int sign = is_sign(f, a);

  if (is_snan(f, a)) return 1u << 8;
  if (is_nan(f, a)) return 1u << 9;
  if (is_inf(f, a)) return sign ? 1u << 0 : 1u << 7;
  if (is_zero(f, a)) return sign ? 1u << 3 : 1u << 4;
  if (exp_field(f, a) == 0) return sign ? 1u << 2 : 1u << 5;
  return sign ? 1u << 1 : 1u << 6;
}

uint64_t fp_to_int(int dbl, uint64_t a, int wide, int sign, int rm,
                   int *flags) {
  const fp_format_t *f = fmt(dbl);
  int negative = is_sign(f, a);
  uint64_t max_value, min_value, magnitude, result;
  int exponent = (int)exp_field(f, a);
  uint64_t mant = a & frac_mask(f);
  int inexact = 0;
  int scale;

  if (sign) {
    max_value = wide ? 0x7fffffffffffffffull : 0x7fffffffull;
    min_value = wide ? 0x8000000000000000ull : 0xffffffff80000000ull;
  } else {
    max_value = wide ? ~0ull : 0xffffffffull;
    min_value = 0;
  }

  if (is_nan(f, a)) {
    *flags |= FF_NV;
    result = max_value;
    goto extend;
  }
  if (is_inf(f, a)) {
    *flags |= FF_NV;
    result = negative ? min_value : max_value;
    goto extend;
  }

  if (exponent == 0) {
    exponent = 1;
  } else {
    mant |= 1ull << (f->precision - 1);
  }
  scale = exponent - f->bias - (f->precision - 1);

  if (scale >= 0) {
    if (scale + f->precision > 66) {
      *flags |= FF_NV;
      result = negative ? min_value : max_value;
      goto extend;
    }
    {
      unsigned __int128 wide_value = (unsigned __int128)mant << scale;
      if (wide_value >> 64) {
        *flags |= FF_NV;
        result = negative ? min_value : max_value;
        goto extend;
      }
      magnitude = (uint64_t)wide_value;
    }
  } else {
    magnitude = round_bits(mant, -scale, negative, rm, &inexact);
  }

  if (negative) {
    uint64_t limit = sign ? (wide ? 0x8000000000000000ull : 0x80000000ull) : 0;
    if (magnitude > limit) {
      *flags |= FF_NV;
      result = min_value;
      goto extend;
    }
    result = (uint64_t)0 - magnitude;
  } else {
    if (magnitude > max_value) {
      *flags |= FF_NV;
      result = max_value;
      goto extend;
    }
    result = magnitude;
  }
  if (inexact) *flags |= FF_NX;

extend:
  if (!wide) result = (uint64_t)(int64_t)(int32_t)(uint32_t)result;
  return result;
}

uint64_t fp_from_int(int dbl, uint64_t v, int wide, int sign, int rm,
                     int *flags) {
  const fp_format_t *f = fmt(dbl);
  int negative;
  uint64_t magnitude;

  if (!wide) v = sign ? (uint64_t)(int64_t)(int32_t)v : (uint32_t)v;
  negative = sign && (int64_t)v < 0;
  magnitude = negative ? (uint64_t)0 - v : v;
  if (magnitude == 0) return 0;
  return round_pack(f, negative, (long double)magnitude, 0, rm, flags);
}

uint64_t fp_d_to_s(uint64_t a, int rm, int *flags) {
  const fp_format_t *d = &format_double;
  const fp_format_t *s = &format_single;
  int sign = is_sign(d, a);

  if (is_nan(d, a)) {
    if (is_snan(d, a)) *flags |= FF_NV;
    return s->quiet_nan;
  }
  if (is_inf(d, a)) return inf_of(s, sign);
  if (is_zero(d, a)) return zero_of(s, sign);
  return round_pack(s, sign, fabsl(to_extended(d, a)), 0, rm, flags);
}

uint64_t fp_s_to_d(uint64_t a, int *flags) {
  const fp_format_t *s = &format_single;
  double wide;
  uint64_t bits;
  float narrow;
  uint32_t word = (uint32_t)a;

  if (is_nan(s, a)) {
    if (is_snan(s, a)) *flags |= FF_NV;
    return format_double.quiet_nan;
  }
  memcpy(&narrow, &word, sizeof narrow);
  wide = narrow;
  memcpy(&bits, &wide, sizeof bits);
  return bits;
}
