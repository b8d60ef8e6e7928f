#include <string.h>

#include "dgf_ref_fp.h"
#include "dgf_ref_priv.h"

#define BOX_MASK 0xffffffff00000000ull
#define CANONICAL_NAN_S 0x7fc00000ull

/* rvc expansion */
static uint32_t enc_r(int op, int rd, int f3, int rs1, int rs2, int f7) {
  return (uint32_t)f7 << 25 | (uint32_t)rs2 << 20 | (uint32_t)rs1 << 15 |
         (uint32_t)f3 << 12 | (uint32_t)rd << 7 | (uint32_t)op;
}

static uint32_t enc_i(int op, int rd, int f3, int rs1, int32_t imm) {
  return ((uint32_t)imm & 0xfff) << 20 | (uint32_t)rs1 << 15 |
         (uint32_t)f3 << 12 | (uint32_t)rd << 7 | (uint32_t)op;
}

static uint32_t enc_s(int op, int f3, int rs1, int rs2, int32_t imm) {
  uint32_t u = (uint32_t)imm;
  return ((u >> 5) & 0x7f) << 25 | (uint32_t)rs2 << 20 | (uint32_t)rs1 << 15 |
         (uint32_t)f3 << 12 | (u & 0x1f) << 7 | (uint32_t)op;
}

static uint32_t enc_b(int f3, int rs1, int rs2, int32_t imm) {
  uint32_t u = (uint32_t)imm;
  return ((u >> 12) & 1) << 31 | ((u >> 5) & 0x3f) << 25 | (uint32_t)rs2 << 20 |
         (uint32_t)rs1 << 15 | (uint32_t)f3 << 12 | ((u >> 1) & 0xf) << 8 |
         ((u >> 11) & 1) << 7 | 0x63;
}

static uint32_t enc_j(int rd, int32_t imm) {
  uint32_t u = (uint32_t)imm;
  return ((u >> 20) & 1) << 31 | ((u >> 1) & 0x3ff) << 21 |
         ((u >> 11) & 1) << 20 | ((u >> 12) & 0xff) << 12 | (uint32_t)rd << 7 |
         0x6f;
}

static uint32_t bit(uint32_t c, int position) { return (c >> position) & 1; }

static uint32_t bits(uint32_t c, int high, int low) {
  return (c >> low) & ((1u << (high - low + 1)) - 1);
}

static int32_t sext(uint32_t value, int width) {
  return (int32_t)(value << (32 - width)) >> (32 - width);
}

/* returns 0 for an illegal compressed instruction */
static uint32_t expand_rvc(uint32_t c) {
  int quadrant = c & 3;
  int f3 = bits(c, 15, 13);
  int rd = bits(c, 11, 7);
  int rs2 = bits(c, 6, 2);
  int rdp = bits(c, 4, 2) + 8;
  int rs1p = bits(c, 9, 7) + 8;
  int32_t imm6 = sext(bit(c, 12) << 5 | bits(c, 6, 2), 6);
  uint32_t uimm_d = bits(c, 12, 10) << 3 | bits(c, 6, 5) << 6;
  uint32_t uimm_w = bits(c, 12, 10) << 3 | bit(c, 6) << 2 | bit(c, 5) << 6;

  if (quadrant == 0) {
    switch (f3) {
      case 0: {
        uint32_t nzuimm = bits(c, 12, 11) << 4 | bits(c, 10, 7) << 6 |
                          bit(c, 6) << 2 | bit(c, 5) << 3;
        if (!nzuimm) return 0;
        return enc_i(0x13, rdp, 0, 2, (int32_t)nzuimm);
      }
      case 1: return enc_i(0x07, rdp, 3, rs1p, (int32_t)uimm_d);
      case 2: return enc_i(0x03, rdp, 2, rs1p, (int32_t)uimm_w);
      case 3: return enc_i(0x03, rdp, 3, rs1p, (int32_t)uimm_d);
      case 5: return enc_s(0x27, 3, rs1p, rdp, (int32_t)uimm_d);
      case 6: return enc_s(0x23, 2, rs1p, rdp, (int32_t)uimm_w);
      case 7: return enc_s(0x23, 3, rs1p, rdp, (int32_t)uimm_d);
      default: return 0;
    }
  }

  if (quadrant == 1) {
    switch (f3) {
      case 0: return enc_i(0x13, rd, 0, rd, imm6);
      case 1:
        if (!rd) return 0;
        return enc_i(0x1b, rd, 0, rd, imm6);
      case 2: return enc_i(0x13, rd, 0, 0, imm6);
      case 3:
        if (rd == 2) {
          int32_t nzimm = sext(bit(c, 12) << 9 | bit(c, 6) << 4 | bit(c, 5) << 6 |
                                   bits(c, 4, 3) << 7 | bit(c, 2) << 5,
                               10);
          if (!nzimm) return 0;
          return enc_i(0x13, 2, 0, 2, nzimm);
        }
        if (!imm6) return 0;
        return ((uint32_t)imm6 << 12) | (uint32_t)rd << 7 | 0x37;
      case 4: {
        int funct2 = bits(c, 11, 10);
        uint32_t shamt = bit(c, 12) << 5 | bits(c, 6, 2);
        if (funct2 == 0) return enc_i(0x13, rs1p, 5, rs1p, (int32_t)shamt);
        if (funct2 == 1)
          return enc_i(0x13, rs1p, 5, rs1p, (int32_t)(shamt | 0x400));
        if (funct2 == 2) return enc_i(0x13, rs1p, 7, rs1p, imm6);
        switch (bit(c, 12) << 2 | bits(c, 6, 5)) {
          case 0: return enc_r(0x33, rs1p, 0, rs1p, rdp, 0x20);
          case 1: return enc_r(0x33, rs1p, 4, rs1p, rdp, 0);
          case 2: return enc_r(0x33, rs1p, 6, rs1p, rdp, 0);
          case 3: return enc_r(0x33, rs1p, 7, rs1p, rdp, 0);
          case 4: return enc_r(0x3b, rs1p, 0, rs1p, rdp, 0x20);
          case 5: return enc_r(0x3b, rs1p, 0, rs1p, rdp, 0);
          default: return 0;
        }
      }
      case 5: {
        int32_t offset = sext(bit(c, 12) << 11 | bit(c, 11) << 4 |
                                  bits(c, 10, 9) << 8 | bit(c, 8) << 10 |
                                  bit(c, 7) << 6 | bit(c, 6) << 7 |
                                  bits(c, 5, 3) << 1 | bit(c, 2) << 5,
                              12);
        return enc_j(0, offset);
      }
      default: {
        int32_t offset = sext(bit(c, 12) << 8 | bits(c, 11, 10) << 3 |
                                  bits(c, 6, 5) << 6 | bits(c, 4, 3) << 1 |
                                  bit(c, 2) << 5,
                              9);
        return enc_b(f3 == 6 ? 0 : 1, rs1p, 0, offset);
      }
    }
  }

  if (quadrant == 2) {
    uint32_t lwsp = bit(c, 12) << 5 | bits(c, 6, 4) << 2 | bits(c, 3, 2) << 6;
    uint32_t ldsp = bit(c, 12) << 5 | bits(c, 6, 5) << 3 | bits(c, 4, 2) << 6;
    uint32_t swsp = bits(c, 12, 9) << 2 | bits(c, 8, 7) << 6;
    uint32_t sdsp = bits(c, 12, 10) << 3 | bits(c, 9, 7) << 6;
    switch (f3) {
      case 0:
        return enc_i(0x13, rd, 1, rd, (int32_t)(bit(c, 12) << 5 | bits(c, 6, 2)));
      case 1: return enc_i(0x07, rd, 3, 2, (int32_t)ldsp);
      case 2:
        if (!rd) return 0;
        return enc_i(0x03, rd, 2, 2, (int32_t)lwsp);
      case 3:
        if (!rd) return 0;
        return enc_i(0x03, rd, 3, 2, (int32_t)ldsp);
      case 4:
        if (!bit(c, 12)) {
          if (!rs2) {
            if (!rd) return 0;
            return enc_i(0x67, 0, 0, rd, 0);
          }
          return enc_r(0x33, rd, 0, 0, rs2, 0);
        }
        if (!rs2) {
          if (!rd) return 0x00100073;
          return enc_i(0x67, 1, 0, rd, 0);
        }
        return enc_r(0x33, rd, 0, rd, rs2, 0);
      case 5: return enc_s(0x27, 3, 2, rs2, (int32_t)sdsp);
      case 6: return enc_s(0x23, 2, 2, rs2, (int32_t)swsp);
      default: return enc_s(0x23, 3, 2, rs2, (int32_t)sdsp);
    }
  }
  return 0;
}

/* register writes with commit logging */
static void log_reg(ref_hart_t *h, int kind, int index, uint64_t value) {
  ref_log_t *log = &h->log;
  if (log->n_regw < 8) {
    log->regw[log->n_regw].kind = kind;
    log->regw[log->n_regw].index = index;
    log->regw[log->n_regw].value = value;
    log->n_regw++;
  }
}

void ref_write_x(ref_hart_t *h, int rd, uint64_t value) {
  if (!rd) return;
  h->x[rd] = value;
  h->rd_valid = 1;
  h->rd_fp = 0;
  h->rd = rd;
  log_reg(h, 0, rd, value);
}

static void write_f(ref_hart_t *h, int rd, uint64_t value) {
  h->f[rd] = value;
  h->rd_valid = 1;
  h->rd_fp = 1;
  h->rd = rd;
  ref_dirty_fs(h);
  log_reg(h, 1, rd, value);
}

static void write_f_single(ref_hart_t *h, int rd, uint64_t value) {
  write_f(h, rd, BOX_MASK | (value & 0xffffffffull));
}

static uint64_t read_f_single(ref_hart_t *h, int rs) {
  if ((h->f[rs] & BOX_MASK) != BOX_MASK) return CANONICAL_NAN_S;
  return h->f[rs] & 0xffffffffull;
}

static void raise_flags(ref_hart_t *h, int flags) {
  if (!flags) return;
  h->fflags |= (uint64_t)flags;
  ref_dirty_fs(h);
  ref_log_csr(h, 0x001, h->fflags);
}

static int illegal(ref_trap_t *t, uint32_t raw) {
  t->cause = CAUSE_ILLEGAL;
  t->tval = raw;
  return -1;
}

static int64_t sx32(uint64_t value) { return (int64_t)(int32_t)(uint32_t)value; }

static uint64_t clz64(uint64_t v) { return v ? (uint64_t)__builtin_clzll(v) : 64; }
static uint64_t ctz64(uint64_t v) { return v ? (uint64_t)__builtin_ctzll(v) : 64; }

static uint64_t rotate_right(uint64_t v, unsigned amount, unsigned width) {
  amount &= width - 1;
  if (width == 32) {
    uint32_t w = (uint32_t)v;
    return (uint64_t)sx32(amount ? (w >> amount) | (w << (32 - amount)) : w);
  }
  return amount ? (v >> amount) | (v << (64 - amount)) : v;
}

static uint64_t divide(uint64_t a, uint64_t b, int f3, int word) {
  if (word) {
    int32_t sa = (int32_t)a, sb = (int32_t)b;
    uint32_t ua = (uint32_t)a, ub = (uint32_t)b;
    switch (f3) {
      case 4:
        if (!sb) return ~0ull;
        if (sa == INT32_MIN && sb == -1) return (uint64_t)(int64_t)sa;
        return (uint64_t)(int64_t)(sa / sb);
      case 5:
        if (!ub) return ~0ull;
        return (uint64_t)sx32(ua / ub);
      case 6:
        if (!sb) return (uint64_t)(int64_t)sa;
        if (sa == INT32_MIN && sb == -1) return 0;
        return (uint64_t)(int64_t)(sa % sb);
      default:
        if (!ub) return (uint64_t)sx32(ua);
        return (uint64_t)sx32(ua % ub);
    }
  }
  {
    int64_t sa = (int64_t)a, sb = (int64_t)b;
    switch (f3) {
      case 4:
        if (!sb) return ~0ull;
        if (sa == INT64_MIN && sb == -1) return a;
        return (uint64_t)(sa / sb);
      case 5: return b ? a / b : ~0ull;
      case 6:
        if (!sb) return a;
        if (sa == INT64_MIN && sb == -1) return 0;
        return (uint64_t)(sa % sb);
      default: return b ? a % b : a;
    }
  }
}

static int exec_op(ref_hart_t *h, uint32_t insn, uint32_t raw, ref_trap_t *t) {
  int rd = bits(insn, 11, 7), f3 = bits(insn, 14, 12);
  int f7 = bits(insn, 31, 25);
  uint64_t a = h->x[bits(insn, 19, 15)], b = h->x[bits(insn, 24, 20)];
  int word = (insn & 0x7f) == 0x3b;
  uint64_t r;

  if (word) {
    unsigned shift = b & 31;
    switch (f7 << 3 | f3) {
      case 0x00 << 3 | 0: r = (uint64_t)sx32(a + b); break;
      case 0x20 << 3 | 0: r = (uint64_t)sx32(a - b); break;
      case 0x00 << 3 | 1: r = (uint64_t)sx32((uint32_t)a << shift); break;
      case 0x00 << 3 | 5: r = (uint64_t)sx32((uint32_t)a >> shift); break;
      case 0x20 << 3 | 5: r = (uint64_t)(int64_t)((int32_t)a >> shift); break;
      case 0x01 << 3 | 0: r = (uint64_t)sx32(a * b); break;
      case 0x01 << 3 | 4: case 0x01 << 3 | 5: case 0x01 << 3 | 6:
      case 0x01 << 3 | 7: r = divide(a, b, f3, 1); break;
      case 0x04 << 3 | 0: r = (a & 0xffffffffull) + b; break;
      case 0x04 << 3 | 4:
        if (bits(insn, 24, 20)) return illegal(t, raw);
        r = a & 0xffff;
        break;
      case 0x10 << 3 | 2: r = ((a & 0xffffffffull) << 1) + b; break;
      case 0x10 << 3 | 4: r = ((a & 0xffffffffull) << 2) + b; break;
      case 0x10 << 3 | 6: r = ((a & 0xffffffffull) << 3) + b; break;
      case 0x30 << 3 | 1: r = rotate_right(a, 32 - (b & 31), 32); break;
      case 0x30 << 3 | 5: r = rotate_right(a, b & 31, 32); break;
      default: return illegal(t, raw);
    }
    ref_write_x(h, rd, r);
    return 0;
  }

  switch (f7 << 3 | f3) {
    case 0x00 << 3 | 0: r = a + b; break;
    case 0x20 << 3 | 0: r = a - b; break;
    case 0x00 << 3 | 1: r = a << (b & 63); break;
    case 0x00 << 3 | 2: r = (int64_t)a < (int64_t)b; break;
    case 0x00 << 3 | 3: r = a < b; break;
    case 0x00 << 3 | 4: r = a ^ b; break;
    case 0x00 << 3 | 5: r = a >> (b & 63); break;
    case 0x20 << 3 | 5: r = (uint64_t)((int64_t)a >> (b & 63)); break;
    case 0x00 << 3 | 6: r = a | b; break;
    case 0x00 << 3 | 7: r = a & b; break;
    case 0x01 << 3 | 0: r = a * b; break;
    case 0x01 << 3 | 1:
      r = (uint64_t)(((__int128)(int64_t)a * (__int128)(int64_t)b) >> 64);
      break;
    case 0x01 << 3 | 2:
      r = (uint64_t)(((__int128)(int64_t)a * (__int128)(unsigned __int128)b) >> 64);
      break;
    case 0x01 << 3 | 3:
      r = (uint64_t)(((unsigned __int128)a * b) >> 64);
      break;
    case 0x01 << 3 | 4: case 0x01 << 3 | 5: case 0x01 << 3 | 6:
    case 0x01 << 3 | 7: r = divide(a, b, f3, 0); break;
    case 0x10 << 3 | 2: r = (a << 1) + b; break;
    case 0x10 << 3 | 4: r = (a << 2) + b; break;
    case 0x10 << 3 | 6: r = (a << 3) + b; break;
    case 0x20 << 3 | 7: r = a & ~b; break;
    case 0x20 << 3 | 6: r = a | ~b; break;
    case 0x20 << 3 | 4: r = ~(a ^ b); break;
    case 0x05 << 3 | 4: r = (int64_t)a < (int64_t)b ? a : b; break;
    case 0x05 << 3 | 5: r = a < b ? a : b; break;
    case 0x05 << 3 | 6: r = (int64_t)a > (int64_t)b ? a : b; break;
    case 0x05 << 3 | 7: r = a > b ? a : b; break;
    case 0x30 << 3 | 1: r = rotate_right(a, 64 - (b & 63), 64); break;
    case 0x30 << 3 | 5: r = rotate_right(a, b & 63, 64); break;
    default: return illegal(t, raw);
  }
  ref_write_x(h, rd, r);
  return 0;
}

static int exec_op_imm(ref_hart_t *h, uint32_t insn, uint32_t raw,
                       ref_trap_t *t) {
  int rd = bits(insn, 11, 7), f3 = bits(insn, 14, 12);
  uint64_t a = h->x[bits(insn, 19, 15)];
  int64_t imm = (int32_t)insn >> 20;
  uint32_t imm12 = bits(insn, 31, 20);
  unsigned shamt = bits(insn, 25, 20);
  int top6 = bits(insn, 31, 26);
  uint64_t r;

  if ((insn & 0x7f) == 0x1b) {
    int f7 = bits(insn, 31, 25);
    unsigned shamt5 = bits(insn, 24, 20);
    if (f3 == 0) {
      r = (uint64_t)sx32(a + (uint64_t)imm);
    } else if (f3 == 1 && f7 == 0) {
      r = (uint64_t)sx32((uint32_t)a << shamt5);
    } else if (f3 == 1 && top6 == 0x02) {
      r = (a & 0xffffffffull) << shamt;
    } else if (f3 == 1 && imm12 == 0x600) {
      r = (uint32_t)a ? (uint64_t)__builtin_clz((uint32_t)a) : 32;
    } else if (f3 == 1 && imm12 == 0x601) {
      r = (uint32_t)a ? (uint64_t)__builtin_ctz((uint32_t)a) : 32;
    } else if (f3 == 1 && imm12 == 0x602) {
      r = (uint64_t)__builtin_popcount((uint32_t)a);
    } else if (f3 == 5 && f7 == 0) {
      r = (uint64_t)sx32((uint32_t)a >> shamt5);
    } else if (f3 == 5 && f7 == 0x20) {
      r = (uint64_t)(int64_t)((int32_t)a >> shamt5);
    } else if (f3 == 5 && f7 == 0x30) {
      r = rotate_right(a, shamt5, 32);
    } else {
      return illegal(t, raw);
    }
    ref_write_x(h, rd, r);
    return 0;
  }

  switch (f3) {
    case 0: r = a + (uint64_t)imm; break;
    case 2: r = (int64_t)a < imm; break;
    case 3: r = a < (uint64_t)imm; break;
    case 4: r = a ^ (uint64_t)imm; break;
    case 6: r = a | (uint64_t)imm; break;
    case 7: r = a & (uint64_t)imm; break;
    case 1:
      if (top6 == 0) r = a << shamt;
      else if (imm12 == 0x600) r = clz64(a);
      else if (imm12 == 0x601) r = ctz64(a);
      else if (imm12 == 0x602) r = (uint64_t)__builtin_popcountll(a);
      else if (imm12 == 0x604) r = (uint64_t)(int64_t)(int8_t)a;
      else if (imm12 == 0x605) r = (uint64_t)(int64_t)(int16_t)a;
      else return illegal(t, raw);
      break;
    default:
      if (top6 == 0) {
        r = a >> shamt;
      } else if (top6 == 0x10) {
        r = (uint64_t)((int64_t)a >> shamt);
      } else if (top6 == 0x18) {
        r = rotate_right(a, shamt, 64);
      } else if (imm12 == 0x287) {
        r = 0;
        for (int i = 0; i < 8; i++)
          if ((a >> (8 * i)) & 0xff) r |= 0xffull << (8 * i);
      } else if (imm12 == 0x6b8) {
        r = __builtin_bswap64(a);
      } else {
        return illegal(t, raw);
      }
      break;
  }
  ref_write_x(h, rd, r);
  return 0;
}

static int exec_amo(ref_hart_t *h, uint32_t insn, uint32_t raw, ref_trap_t *t) {
  int rd = bits(insn, 11, 7), f3 = bits(insn, 14, 12);
  int funct5 = bits(insn, 31, 27);
  uint64_t va = h->x[bits(insn, 19, 15)];
  uint64_t src = h->x[bits(insn, 24, 20)];
  int size = f3 == 3 ? 8 : 4;
  uint64_t pa, old, r;

  if (f3 != 2 && f3 != 3) return illegal(t, raw);

  if (funct5 == 0x02) {
    if (bits(insn, 24, 20)) return illegal(t, raw);
    if (ref_amo_translate(h, va, size, 1, &pa, t)) return -1;
    old = ref_phys_read(h, pa, size);
    if (size == 4) old = (uint64_t)sx32(old);
    h->res_valid = 1;
    h->res_line = pa & ~63ull;
    h->log.load_addr[h->log.n_load++] = va;
    ref_write_x(h, rd, old);
    return 0;
  }

  if (funct5 == 0x03) {
    int success;
    if (ref_amo_translate(h, va, size, 0, &pa, t)) return -1;
    success = h->res_valid && h->res_line == (pa & ~63ull);
    h->res_valid = 0;
    if (success) {
      uint64_t data = size == 4 ? src & 0xffffffffull : src;
      ref_phys_write(h, pa, size, data);
      h->log.store_addr[0] = va;
      h->log.store_data[0] = data;
      h->log.store_size[0] = size;
      h->log.store_paddr[0] = pa;
      h->log.n_store = 1;
    }
    ref_write_x(h, rd, success ? 0 : 1);
    return 0;
  }

  if (ref_amo_translate(h, va, size, 0, &pa, t)) return -1;
  old = ref_phys_read(h, pa, size);
  if (size == 4) {
    old = (uint64_t)sx32(old);
    src = (uint64_t)sx32(src);
  }
  switch (funct5) {
    case 0x01: r = src; break;
    case 0x00: r = old + src; break;
    case 0x04: r = old ^ src; break;
    case 0x0c: r = old & src; break;
    case 0x08: r = old | src; break;
    case 0x10: r = (int64_t)old < (int64_t)src ? old : src; break;
    case 0x14: r = (int64_t)old > (int64_t)src ? old : src; break;
    case 0x18: r = old < src ? old : src; break;
    case 0x1c: r = old > src ? old : src; break;
    default: return illegal(t, raw);
  }
  if (size == 4) r &= 0xffffffffull;
  ref_phys_write(h, pa, size, r);
  h->log.load_addr[0] = va;
  h->log.n_load = 1;
  h->log.store_addr[0] = va;
  h->log.store_data[0] = r;
  h->log.store_size[0] = size;
  h->log.store_paddr[0] = pa;
  h->log.n_store = 1;
  if (!ref_is_main(h, pa, size)) h->log.io_load = 1;
  ref_write_x(h, rd, old);
  return 0;
}

static int exec_system(ref_hart_t *h, uint32_t insn, uint32_t raw,
                       uint64_t *next_pc, ref_trap_t *t) {
  int rd = bits(insn, 11, 7), f3 = bits(insn, 14, 12);
  int rs1 = bits(insn, 19, 15);
  int csr = (int)bits(insn, 31, 20);
  uint64_t old = 0, operand, value;
  int do_write, do_read, nondet = 0;

  if (f3 == 0) {
    if (insn == 0x00000073) {
      t->cause = h->priv == PRV_U ? CAUSE_ECALL_U
                 : h->priv == PRV_S ? CAUSE_ECALL_S : CAUSE_ECALL_M;
      t->tval = 0;
      return -1;
    }
    if (insn == 0x00100073) {
      t->cause = CAUSE_BREAKPOINT;
      t->tval = h->pc;
      return -1;
    }
    if (insn == 0x30200073) {
      uint64_t mpp = (h->mstatus & MSTATUS_MPP) >> 11;
      if (h->priv < PRV_M) return illegal(t, raw);
      h->mstatus &= ~MSTATUS_MIE;
      if (h->mstatus & MSTATUS_MPIE) h->mstatus |= MSTATUS_MIE;
      h->mstatus |= MSTATUS_MPIE;
      h->mstatus &= ~MSTATUS_MPP;
      if (mpp != PRV_M) h->mstatus &= ~MSTATUS_MPRV;
      h->priv = (int)mpp;
      *next_pc = h->mepc;
      ref_log_csr(h, 0x300, h->mstatus | ((h->mstatus & MSTATUS_FS) == MSTATUS_FS
                                             ? MSTATUS_SD : 0));
      return 0;
    }
    if (insn == 0x10200073) {
      int spp = (h->mstatus & MSTATUS_SPP) ? PRV_S : PRV_U;
      if (h->priv < PRV_S) return illegal(t, raw);
      if (h->priv == PRV_S && (h->mstatus & MSTATUS_TSR)) return illegal(t, raw);
      h->mstatus &= ~MSTATUS_SIE;
      if (h->mstatus & MSTATUS_SPIE) h->mstatus |= MSTATUS_SIE;
      h->mstatus |= MSTATUS_SPIE;
      h->mstatus &= ~MSTATUS_SPP;
      h->mstatus &= ~MSTATUS_MPRV;
      h->priv = spp;
      *next_pc = h->sepc;
      ref_log_csr(h, 0x300, h->mstatus | ((h->mstatus & MSTATUS_FS) == MSTATUS_FS
                                             ? MSTATUS_SD : 0));
      return 0;
    }
    if (insn == 0x10500073) {
      if (h->priv == PRV_U) return illegal(t, raw);
      if (h->priv == PRV_S && (h->mstatus & MSTATUS_TW)) return illegal(t, raw);
      return 0;
    }
    if (bits(insn, 31, 25) == 0x09 && rd == 0) {
      if (h->priv == PRV_U) return illegal(t, raw);
      if (h->priv == PRV_S && (h->mstatus & MSTATUS_TVM)) return illegal(t, raw);
      return 0;
    }
    return illegal(t, raw);
  }
  if (f3 == 4) return illegal(t, raw);

  operand = f3 >= 5 ? (uint64_t)rs1 : h->x[rs1];
  do_write = (f3 & 3) == 1 || rs1 != 0;
  do_read = !((f3 & 3) == 1 && rd == 0);
  if (!ref_csr_access_ok(h, csr, do_write)) return illegal(t, raw);
  if (ref_csr_read(h, csr, &old, &nondet)) return illegal(t, raw);
  if (do_write) {
    /* a set or clear of mip takes the software SEIP bit, never the seip line */
    uint64_t base = csr == 0x344 ? (old & ~MIP_SEIP) | (h->mip & MIP_SEIP) : old;
    if ((f3 & 3) == 1) value = operand;
    else if ((f3 & 3) == 2) value = base | operand;
    else value = base & ~operand;
    ref_csr_write(h, csr, value);
  }
  if (do_read) {
    if (nondet) h->log.nondet = 1;
    ref_write_x(h, rd, old);
  }
  return 0;
}

static int fp_rm(ref_hart_t *h, int f3, int *rm) {
  *rm = f3 == 7 ? (int)h->frm : f3;
  return *rm > 4 ? -1 : 0;
}

static int exec_fp(ref_hart_t *h, uint32_t insn, uint32_t raw, ref_trap_t *t) {
  int opcode = insn & 0x7f;
  int rd = bits(insn, 11, 7), f3 = bits(insn, 14, 12);
  int rs1 = bits(insn, 19, 15), rs2 = bits(insn, 24, 20);
  int f7 = bits(insn, 31, 25);
  int dbl = f7 & 1;
  int flags = 0, rm = 0;
  uint64_t a, b, r;

  if (!(h->mstatus & MSTATUS_FS)) return illegal(t, raw);

  if (opcode == 0x07 || opcode == 0x27) {
    uint64_t va = h->x[rs1] +
                  (uint64_t)(int64_t)(opcode == 0x07
                                          ? (int32_t)insn >> 20
                                          : ((int32_t)insn >> 25) << 5 | rd);
    int size = f3 == 3 ? 8 : 4;
    if (f3 != 2 && f3 != 3) return illegal(t, raw);
    if (opcode == 0x07) {
      uint64_t value;
      if (ref_load(h, va, size, &value, 0, t)) return -1;
      if (h->log.io_load) h->log.nondet = 1;
      if (size == 4) write_f_single(h, rd, value);
      else write_f(h, rd, value);
    } else {
      if (ref_store(h, va, size, h->f[rs2], 0, t)) return -1;
    }
    return 0;
  }

  if (opcode != 0x53) {
    int fmt = bits(insn, 26, 25);
    int rs3 = bits(insn, 31, 27);
    uint64_t c;
    if (fmt > 1 || fp_rm(h, f3, &rm)) return illegal(t, raw);
    dbl = fmt;
    a = dbl ? h->f[rs1] : read_f_single(h, rs1);
    b = dbl ? h->f[rs2] : read_f_single(h, rs2);
    c = dbl ? h->f[rs3] : read_f_single(h, rs3);
    {
      uint64_t sign = dbl ? 1ull << 63 : 1ull << 31;
      if (opcode == 0x47 || opcode == 0x4f) c ^= sign;
      if (opcode == 0x4b || opcode == 0x4f) a ^= sign;
    }
    r = fp_fma(dbl, a, b, c, rm, &flags);
    if (dbl) write_f(h, rd, r);
    else write_f_single(h, rd, r);
    raise_flags(h, flags);
    return 0;
  }

  if ((f7 >> 1) > 0x3c || (f7 & 2)) return illegal(t, raw);
  a = dbl ? h->f[rs1] : read_f_single(h, rs1);
  b = dbl ? h->f[rs2] : read_f_single(h, rs2);

  switch (f7 >> 2) {
    case 0x00: case 0x01: case 0x02: case 0x03: case 0x0b:
      if (fp_rm(h, f3, &rm)) return illegal(t, raw);
      switch (f7 >> 2) {
        case 0x00: r = fp_add(dbl, a, b, rm, &flags); break;
        case 0x01: r = fp_sub(dbl, a, b, rm, &flags); break;
        case 0x02: r = fp_mul(dbl, a, b, rm, &flags); break;
        case 0x03: r = fp_div(dbl, a, b, rm, &flags); break;
        default:
          if (rs2) return illegal(t, raw);
          r = fp_sqrt(dbl, a, rm, &flags);
          break;
      }
      break;
    case 0x04: {
      uint64_t sign = dbl ? 1ull << 63 : 1ull << 31;
      if (f3 == 0) r = (a & ~sign) | (b & sign);
      else if (f3 == 1) r = (a & ~sign) | (~b & sign);
      else if (f3 == 2) r = a ^ (b & sign);
      else return illegal(t, raw);
      break;
    }
    case 0x05:
      if (f3 == 0) r = fp_min(dbl, a, b, &flags);
      else if (f3 == 1) r = fp_max(dbl, a, b, &flags);
      else return illegal(t, raw);
      break;
    case 0x08:
      if (fp_rm(h, f3, &rm)) return illegal(t, raw);
      if (dbl && rs2 == 0) {
        r = fp_s_to_d(read_f_single(h, rs1), &flags);
      } else if (!dbl && rs2 == 1) {
        r = fp_d_to_s(h->f[rs1], rm, &flags);
      } else {
        return illegal(t, raw);
      }
      break;
    case 0x14:
      if (f3 == 2) r = (uint64_t)fp_eq(dbl, a, b, &flags);
      else if (f3 == 1) r = (uint64_t)fp_lt(dbl, a, b, &flags);
      else if (f3 == 0) r = (uint64_t)fp_le(dbl, a, b, &flags);
      else return illegal(t, raw);
      ref_write_x(h, rd, r);
      raise_flags(h, flags);
      return 0;
    case 0x18:
      if (rs2 > 3 || fp_rm(h, f3, &rm)) return illegal(t, raw);
      r = fp_to_int(dbl, a, rs2 >> 1, !(rs2 & 1), rm, &flags);
      ref_write_x(h, rd, r);
      raise_flags(h, flags);
      return 0;
    case 0x1a:
      if (rs2 > 3 || fp_rm(h, f3, &rm)) return illegal(t, raw);
      r = fp_from_int(dbl, h->x[rs1], rs2 >> 1, !(rs2 & 1), rm, &flags);
      break;
    case 0x1c:
      if (rs2) return illegal(t, raw);
      if (f3 == 0) r = dbl ? h->f[rs1] : (uint64_t)sx32(h->f[rs1]);
      else if (f3 == 1) r = fp_class(dbl, a);
      else return illegal(t, raw);
      ref_write_x(h, rd, r);
      return 0;
    case 0x1e:
      if (rs2 || f3) return illegal(t, raw);
      r = h->x[rs1];
      break;
    default:
      return illegal(t, raw);
  }

  if (dbl) write_f(h, rd, r);
  else write_f_single(h, rd, r);
  raise_flags(h, flags);
  return 0;
}

static int execute(ref_hart_t *h, uint32_t insn, uint32_t raw, int length,
                   uint64_t *next_pc, ref_trap_t *t) {
  int opcode = insn & 0x7f;
  int rd = bits(insn, 11, 7), f3 = bits(insn, 14, 12);
  int rs1 = bits(insn, 19, 15), rs2 = bits(insn, 24, 20);
  int64_t imm_i = (int32_t)insn >> 20;
  int64_t imm_s = ((int32_t)insn >> 25) << 5 | rd;
  uint64_t pc = h->pc;

  *next_pc = pc + (uint64_t)length;
  switch (opcode) {
    case 0x37:
      ref_write_x(h, rd, (uint64_t)(int64_t)(int32_t)(insn & 0xfffff000u));
      return 0;
    case 0x17:
      ref_write_x(h, rd, pc + (uint64_t)(int64_t)(int32_t)(insn & 0xfffff000u));
      return 0;
    case 0x6f: {
      int64_t offset = sext(bit(insn, 31) << 20 | bits(insn, 19, 12) << 12 |
                                bit(insn, 20) << 11 | bits(insn, 30, 21) << 1,
                            21);
      ref_write_x(h, rd, *next_pc);
      *next_pc = pc + (uint64_t)offset;
      return 0;
    }
    case 0x67: {
      uint64_t target = (h->x[rs1] + (uint64_t)imm_i) & ~1ull;
      if (f3) return illegal(t, raw);
      ref_write_x(h, rd, *next_pc);
      *next_pc = target;
      return 0;
    }
    case 0x63: {
      int64_t offset = sext(bit(insn, 31) << 12 | bit(insn, 7) << 11 |
                                bits(insn, 30, 25) << 5 | bits(insn, 11, 8) << 1,
                            13);
      uint64_t a = h->x[rs1], b = h->x[rs2];
      int taken;
      switch (f3) {
        case 0: taken = a == b; break;
        case 1: taken = a != b; break;
        case 4: taken = (int64_t)a < (int64_t)b; break;
        case 5: taken = (int64_t)a >= (int64_t)b; break;
        case 6: taken = a < b; break;
        case 7: taken = a >= b; break;
        default: return illegal(t, raw);
      }
      if (taken) *next_pc = pc + (uint64_t)offset;
      return 0;
    }
    case 0x03: {
      static const int sizes[8] = {1, 2, 4, 8, 1, 2, 4, 0};
      uint64_t value;
      int size = sizes[f3];
      if (!size) return illegal(t, raw);
      if (ref_load(h, h->x[rs1] + (uint64_t)imm_i, size, &value, 0, t)) return -1;
      if (f3 < 3) value = (uint64_t)((int64_t)(value << (64 - 8 * size)) >> (64 - 8 * size));
      if (h->log.io_load) h->log.nondet = 1;
      ref_write_x(h, rd, value);
      return 0;
    }
    case 0x23:
      if (f3 > 3) return illegal(t, raw);
      return ref_store(h, h->x[rs1] + (uint64_t)imm_s, 1 << f3, h->x[rs2], 0, t);
    case 0x13: case 0x1b:
      return exec_op_imm(h, insn, raw, t);
    case 0x33: case 0x3b:
      return exec_op(h, insn, raw, t);
    case 0x0f:
      if (f3 == 0 || f3 == 1) return 0;
      return illegal(t, raw);
    case 0x73:
      return exec_system(h, insn, raw, next_pc, t);
    case 0x2f:
      return exec_amo(h, insn, raw, t);
    case 0x07: case 0x27: case 0x43: case 0x47: case 0x4b: case 0x4f: case 0x53:
      return exec_fp(h, insn, raw, t);
    default:
      return illegal(t, raw);
  }
}

/* one instruction or trap; returns 0 */
int ref_step(ref_hart_t *h, uint32_t *insn_out, int *trapped) {
  ref_trap_t t = {0, 0};
  uint16_t low, high;
  uint32_t raw, insn;
  int length;
  uint64_t next_pc;

  memset(&h->log, 0, sizeof h->log);
  h->minstret_written = 0;
  h->csr_written = 0;
  h->rd_valid = 0;
  *trapped = 0;
  *insn_out = 0;

  if (ref_fetch16(h, h->pc, &low, &t)) goto trap;
  if ((low & 3) == 3) {
    if (ref_fetch16(h, h->pc + 2, &high, &t)) goto trap;
    raw = (uint32_t)low | (uint32_t)high << 16;
    insn = raw;
    length = 4;
  } else {
    raw = low;
    insn = expand_rvc(low);
    length = 2;
    if (!insn) {
      illegal(&t, raw);
      *insn_out = raw;
      goto trap;
    }
  }
  *insn_out = raw;

  if (execute(h, insn, raw, length, &next_pc, &t)) goto trap;

  h->pc = next_pc;
  if (!h->minstret_written && !(h->mcountinhibit & 4)) h->minstret++;
  if (!(h->mcountinhibit & 1)) h->mcycle++;
  return 0;

trap:
  memset(&h->log, 0, sizeof h->log);
  h->rd_valid = 0;
  h->csr_written = 0;
  *trapped = 1;
  h->trap_cause = t.cause;
  h->trap_tval = t.tval;
  ref_take_trap(h, t.cause, t.tval);
  if (!(h->mcountinhibit & 1)) h->mcycle++;
  return 0;
}
