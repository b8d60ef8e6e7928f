#!/usr/bin/env python3
"""Write FPU test vectors with expected results and flags from SoftFloat.

Each line holds: fu op fmt imm rm frm int_dest a b c expected flags, all in
hex. fu, op and the conversion codes follow dgf_pkg. Single-precision
operands are NaN-boxed, except for a share that is deliberately not.
"""

import argparse
import random
import sys

import softfloatpy as sf

FU_I2F, FU_FMA, FU_FADD, FU_FMISC, FU_FCVT, FU_FDIV = 5, 9, 10, 11, 12, 13
OPS = dict(madd=0, msub=1, nmsub=2, nmadd=3, mul=4, add=5, sub=6, div=7, sqrt=8,
           sgnj=9, sgnjn=10, sgnjx=11, min=12, max=13, eq=14, lt=15, le=16,
           cls=17, mv_x_f=18, mv_f_x=19, cvt_f_f=20, cvt_i_f=21, cvt_f_i=22)
MODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
         sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]
INT_KINDS = ["i32", "ui32", "i64", "ui64"]
MASK64 = (1 << 64) - 1
BOX = 0xffffffff00000000

FMT = {
    0: dict(width=32, ebits=8, fbits=23, cls=sf.Float32, p="f32", qnan=0x7fc00000),
    1: dict(width=64, ebits=11, fbits=52, cls=sf.Float64, p="f64",
            qnan=0x7ff8000000000000),
}


def pack(fmt, sign, exponent, frac):
    f = FMT[fmt]
    return (sign << (f["width"] - 1)) | (exponent << f["fbits"]) | frac


def specials(fmt):
    f = FMT[fmt]
    top = (1 << f["ebits"]) - 1
    bias = top >> 1
    fb = f["fbits"]
    out = []
    for s in (0, 1):
        out += [pack(fmt, s, 0, 0), pack(fmt, s, 0, 1), pack(fmt, s, 0, (1 << fb) - 1),
                pack(fmt, s, 0, 1 << (fb - 1)), pack(fmt, s, 1, 0), pack(fmt, s, 1, 1),
                pack(fmt, s, bias, 0), pack(fmt, s, bias, 1), pack(fmt, s, bias - 1, (1 << fb) - 1),
                pack(fmt, s, bias + 1, 1 << (fb - 1)), pack(fmt, s, top - 1, (1 << fb) - 1),
                pack(fmt, s, top - 1, 0), pack(fmt, s, top, 0), pack(fmt, s, top, 1 << (fb - 1)),
                pack(fmt, s, top, 1), pack(fmt, s, top, 5), pack(fmt, s, bias + 31, 0),
                pack(fmt, s, bias + 63, (1 << fb) - 1), pack(fmt, s, bias + 64, 0),
                pack(fmt, s, bias + 30, (1 << fb) - 1), pack(fmt, s, bias + 32, 1)]
    return out


def random_value(fmt, rng):
    f = FMT[fmt]
    top = (1 << f["ebits"]) - 1
    bias = top >> 1
    fb = f["fbits"]
    pick = rng.random()
    if pick < 0.1:
        return rng.getrandbits(f["width"])
    if pick < 0.3:
        exponent = rng.choice([0, 1, 2, fb, fb + 1, top - 2, top - 1])
    elif pick < 0.45:
        exponent = rng.randrange(bias - 80, bias + 80)
    else:
        exponent = rng.randrange(bias - 6, bias + 6)
    if rng.random() < 0.4:
        frac = 0
        for _ in range(rng.randrange(1, 4)):
            frac |= 1 << rng.randrange(fb)
    else:
        frac = rng.getrandbits(fb)
    return pack(fmt, rng.getrandbits(1), exponent, frac)


def operand(fmt, rng, pool):
    bits = rng.choice(pool) if rng.random() < 0.3 else random_value(fmt, rng)
    if fmt == 1:
        return bits
    if rng.random() < 0.02:
        return rng.getrandbits(64)
    return BOX | bits


def unboxed(fmt, raw):
    if fmt == 1:
        return raw
    return raw & 0xffffffff if (raw >> 32) == 0xffffffff else FMT[0]["qnan"]


def as_float(fmt, bits):
    f = FMT[fmt]
    return f["cls"].from_bytes(bits.to_bytes(f["width"] // 8, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def boxed(fmt, bits):
    return bits if fmt == 1 else BOX | bits


def is_nan(fmt, bits):
    f = FMT[fmt]
    e = (bits >> f["fbits"]) & ((1 << f["ebits"]) - 1)
    return e == (1 << f["ebits"]) - 1 and bits & ((1 << f["fbits"]) - 1) != 0


def is_snan(fmt, bits):
    return is_nan(fmt, bits) and not (bits >> (FMT[fmt]["fbits"] - 1)) & 1


def sext32(v):
    v &= 0xffffffff
    return v | 0xffffffff00000000 if v >> 31 else v


def classify(fmt, x):
    f = FMT[fmt]
    sign = x >> (f["width"] - 1)
    e = (x >> f["fbits"]) & ((1 << f["ebits"]) - 1)
    frac = x & ((1 << f["fbits"]) - 1)
    top = (1 << f["ebits"]) - 1
    if e == top and frac:
        return 1 << 9 if frac >> (f["fbits"] - 1) else 1 << 8
    if e == top:
        return 1 if sign else 1 << 7
    if e == 0 and frac == 0:
        return 1 << 3 if sign else 1 << 4
    if e == 0:
        return 1 << 2 if sign else 1 << 5
    return 1 << 1 if sign else 1 << 6


def expect(name, fmt, rm, a, b, c, kind=0):
    """Expected (result, flags, int_dest) for raw 64-bit operands."""
    sf.set_rounding_mode(MODES[rm])
    sf.set_exception_flags(0)
    p = FMT[fmt]["p"]
    x, y, z = unboxed(fmt, a), unboxed(fmt, b), unboxed(fmt, c)
    fx, fy, fz = as_float(fmt, x), as_float(fmt, y), as_float(fmt, z)
    call = lambda fn, *args: bits_of(getattr(sf, f"{p}_{fn}")(*args))
    sign = 1 << (FMT[fmt]["width"] - 1)
    if name in ("madd", "msub", "nmsub", "nmadd"):
        if name in ("nmsub", "nmadd"):
            fx = as_float(fmt, x ^ sign) if not is_nan(fmt, x) else fx
        if name in ("msub", "nmadd"):
            fz = as_float(fmt, z ^ sign) if not is_nan(fmt, z) else fz
        return boxed(fmt, call("mul_add", fx, fy, fz)), sf.get_exception_flags(), 0
    if name in ("mul", "add", "sub", "div"):
        return boxed(fmt, call(name, fx, fy)), sf.get_exception_flags(), 0
    if name == "sqrt":
        return boxed(fmt, call("sqrt", fx)), sf.get_exception_flags(), 0
    if name in ("sgnj", "sgnjn", "sgnjx"):
        s = {"sgnj": y & sign, "sgnjn": (y ^ sign) & sign, "sgnjx": (x ^ y) & sign}[name]
        return boxed(fmt, (x & ~sign) | s), 0, 0
    if name in ("min", "max"):
        flags = 16 if is_snan(fmt, x) or is_snan(fmt, y) else 0
        if is_nan(fmt, x) and is_nan(fmt, y):
            return boxed(fmt, FMT[fmt]["qnan"]), flags, 0
        if is_nan(fmt, x):
            return boxed(fmt, y), flags, 0
        if is_nan(fmt, y):
            return boxed(fmt, x), flags, 0
        lt = getattr(sf, f"{p}_lt_quiet")(fx, fy)
        eq = getattr(sf, f"{p}_eq")(fx, fy)
        if eq and (x & ~sign) == 0 and (y & ~sign) == 0:
            neg = (x & y & sign) if name == "max" else ((x | y) & sign)
            return boxed(fmt, sign if neg else 0), flags, 0
        if name == "max":
            return boxed(fmt, y if lt else x), flags, 0
        return boxed(fmt, x if lt else y), flags, 0
    if name in ("eq", "lt", "le"):
        r = int(getattr(sf, f"{p}_{name}")(fx, fy))
        return r, sf.get_exception_flags(), 1
    if name == "cls":
        return classify(fmt, x), 0, 1
    if name == "mv_x_f":
        return (a if fmt == 1 else sext32(a)), 0, 1
    if name == "mv_f_x":
        return (a if fmt == 1 else BOX | (a & 0xffffffff)), 0, 0
    if name == "cvt_f_f":
        if fmt == 1:
            r = bits_of(sf.f32_to_f64(as_float(0, unboxed(0, a))))
        else:
            r = BOX | bits_of(sf.f64_to_f32(as_float(1, a)))
        return r, sf.get_exception_flags(), 0
    if name == "cvt_i_f":
        ik = INT_KINDS[kind]
        r = getattr(sf, f"{p}_to_{ik}")(fx, MODES[rm], True).to_int() & MASK64
        if ik.endswith("32"):
            r = sext32(r)
        return r, sf.get_exception_flags(), 1
    if name == "cvt_f_i":
        ik = INT_KINDS[kind]
        width = 32 if ik.endswith("32") else 64
        raw = a & ((1 << width) - 1)
        if not ik.startswith("u") and raw >> (width - 1):
            raw -= 1 << width
        cls = {"i32": sf.Int32, "ui32": sf.UInt32, "i64": sf.Int64, "ui64": sf.UInt64}[ik]
        r = bits_of(getattr(sf, f"{ik}_to_{p}")(cls.from_int(raw)))
        return boxed(fmt, r), sf.get_exception_flags(), 0
    raise ValueError(name)


FU_OF = dict(madd=FU_FMA, msub=FU_FMA, nmsub=FU_FMA, nmadd=FU_FMA, mul=FU_FMA,
             add=FU_FADD, sub=FU_FADD, div=FU_FDIV, sqrt=FU_FDIV, sgnj=FU_FMISC,
             sgnjn=FU_FMISC, sgnjx=FU_FMISC, min=FU_FMISC, max=FU_FMISC, eq=FU_FMISC,
             lt=FU_FMISC, le=FU_FMISC, cls=FU_FMISC, mv_x_f=FU_FMISC, mv_f_x=FU_I2F,
             cvt_f_f=FU_FCVT, cvt_i_f=FU_FCVT, cvt_f_i=FU_I2F)
ROUNDED = {"madd", "msub", "nmsub", "nmadd", "mul", "add", "sub", "div", "sqrt",
           "cvt_f_f", "cvt_i_f", "cvt_f_i"}


def random_int(rng):
    pick = rng.random()
    if pick < 0.3:
        return rng.getrandbits(64)
    if pick < 0.6:
        return rng.getrandbits(rng.randrange(1, 64))
    edges = [0, 1, 0x7fffffff, 0x80000000, 0xffffffff, 0x100000000, 0x7fffffffffffffff,
             0x8000000000000000, 0xffffffffffffffff, 0xffffffff80000000, (1 << 53) + 1,
             (1 << 24) + 1, (1 << 54) - 1, (1 << 25) - 1]
    return rng.choice(edges) ^ (rng.getrandbits(2) if rng.random() < 0.5 else 0)


def cases(rng, count):
    for fmt in (0, 1):
        pool = specials(fmt)
        box = (lambda v: v) if fmt == 1 else (lambda v: BOX | v)
        for name in FU_OF:
            for n in range(count):
                rm = n % 5
                kinds = range(4) if name in ("cvt_i_f", "cvt_f_i") else [0]
                for kind in kinds:
                    if name in ("cvt_f_i", "mv_f_x"):
                        a = random_int(rng)
                    elif name == "cvt_f_f" and fmt == 0:
                        a = operand(1, rng, specials(1))
                    elif name == "cvt_f_f":
                        a = operand(0, rng, specials(0))
                    else:
                        a = operand(fmt, rng, pool)
                    b = operand(fmt, rng, pool)
                    c = operand(fmt, rng, pool)
                    if n < len(pool) and name not in ("cvt_f_i", "mv_f_x", "cvt_f_f"):
                        a = box(pool[n])
                        b = box(pool[(n * 7 + 3) % len(pool)])
                    yield name, fmt, kind, rm, a, b, c
        # every special against every special for the arithmetic
        for name in ("add", "sub", "mul", "div", "madd", "min", "lt", "eq"):
            for i, x in enumerate(pool):
                for j, y in enumerate(pool):
                    if (i + j) % 3 == 0:
                        yield name, fmt, 0, (i + j) % 5, box(x), box(y), box(pool[(i * j) % len(pool)])


# divide and square root
#
# The quotient or root of two normal operands is never exactly halfway
# between two neighbours, so the halfway cases are built in the subnormal
# range and the normal-range ones lie within one unit of the dividend or
# radicand of a midpoint.


def precision(fmt):
    return FMT[fmt]["fbits"] + 1


def exponent_limits(fmt):
    bias = (1 << (FMT[fmt]["ebits"] - 1)) - 1
    return 1 - bias, bias


def from_integer(fmt, sign, value, scale):
    """Bits of (-1)^sign * value * 2^scale, or None where that is not representable."""
    f = FMT[fmt]
    fb = f["fbits"]
    emin, emax = exponent_limits(fmt)
    if value <= 0:
        return pack(fmt, sign, 0, 0) if value == 0 else None
    shift = precision(fmt) - value.bit_length()
    if shift < 0:
        if value & ((1 << -shift) - 1):
            return None
        significand = value >> -shift
    else:
        significand = value << shift
    exponent = scale - shift + fb
    if exponent > emax:
        return None
    if exponent >= emin:
        return pack(fmt, sign, exponent + (1 - emin), significand - (1 << fb))
    loss = emin - exponent
    if loss > fb + 1 or significand & ((1 << loss) - 1):
        return None
    return pack(fmt, sign, 0, significand >> loss)


def neighbours(fmt, sign, numerator, scale):
    """The operands nearest below and above numerator * 2^scale, one unit either side too."""
    p = precision(fmt)
    drop = max(numerator.bit_length() - p, 0)
    low = numerator >> drop
    out = []
    for step in (-1, 0, 1, 2):
        candidate = low + step
        bits = from_integer(fmt, sign, candidate, scale + drop)
        if bits is not None and candidate.bit_length() <= p and bits not in out:
            out.append(bits)
    return out


def random_significand(fmt, rng, lead=None, rest="random"):
    p = precision(fmt)
    low = p - 6
    if rest == "zeros":
        tail = 0
    elif rest == "ones":
        tail = (1 << low) - 1
    else:
        tail = rng.getrandbits(low)
    if lead is None:
        lead = rng.getrandbits(5)
    return (1 << (p - 1)) | (lead << low) | tail


def repeated_digits(fmt):
    """Significands longer than the format whose radix-4 digits repeat the extremes."""
    length = precision(fmt) // 2 + 4
    return [int("1" + "01" * length, 2), int("1" + "10" * length, 2),
            (1 << (2 * length + 1)) - 1, (1 << (2 * length)) + 1]


def divide_cases(fmt, rng, reps):
    """(class, a, b) for the divider, the operands unboxed."""
    p = precision(fmt)
    fb = FMT[fmt]["fbits"]
    emin, emax = exponent_limits(fmt)
    sign = lambda: rng.getrandbits(1)
    near_one = lambda: rng.randrange(-40, 40)

    # exact quotients, and one unit of the dividend off them
    for _ in range(reps):
        width_q = rng.randrange(1, p)
        width_b = rng.randrange(1, p - width_q + 1)
        quotient = rng.getrandbits(width_q) | (1 << (width_q - 1)) | 1
        divisor = rng.getrandbits(width_b) | (1 << (width_b - 1)) | 1
        sb, scale = near_one(), near_one()
        b = from_integer(fmt, sign(), divisor, sb)
        a = from_integer(fmt, sign(), quotient * divisor, sb + scale)
        yield "exact", a, b
        for off in neighbours(fmt, a >> (FMT[fmt]["width"] - 1), quotient * divisor * 2 + 1,
                              sb + scale - 1)[::3]:
            yield "exact_neighbour", off, b

    # within a unit of a midpoint
    for _ in range(reps):
        midpoint = (rng.getrandbits(p) | (1 << p)) | 1
        divisor = random_significand(fmt, rng)
        sb, scale = near_one(), near_one()
        b = from_integer(fmt, sign(), divisor, sb - fb)
        for a in neighbours(fmt, sign(), midpoint * divisor, sb - fb + scale - p):
            yield "midpoint", a, b

    # exact subnormal quotients, exact ties between subnormals and a unit either side
    for _ in range(reps):
        width_b = rng.randrange(1, p // 2)
        divisor = rng.getrandbits(width_b) | (1 << (width_b - 1)) | 1
        width_q = rng.randrange(1, min(p - width_b, fb) + 1)
        quotient = rng.getrandbits(width_q) | 1
        sb = rng.randrange(0, 60)
        b = from_integer(fmt, sign(), divisor, sb)
        exact = quotient * divisor
        a = from_integer(fmt, sign(), exact, sb + emin - fb)
        if a is not None:
            yield "subnormal_exact", a, b
        a = from_integer(fmt, sign(), exact, sb + emin - fb - 1)
        if a is None:
            continue
        yield "subnormal_tie", a, b
        for off in neighbours(fmt, a >> (FMT[fmt]["width"] - 1), exact * 2 + 1,
                              sb + emin - fb - 2)[::3]:
            yield "subnormal_neighbour", off, b

    # subnormal operands, every normalization shift
    for shift in range(fb):
        for _ in range(max(reps // 40, 1)):
            frac = (1 << (fb - 1 - shift)) | rng.getrandbits(fb - 1 - shift)
            tiny = pack(fmt, sign(), 0, frac)
            other = pack(fmt, sign(), rng.randrange(1, 2 * emax), rng.getrandbits(fb))
            small = pack(fmt, sign(), 0, rng.getrandbits(fb) | 1)
            yield "subnormal_dividend", tiny, other
            yield "subnormal_divisor", other, tiny
            yield "subnormal_both", tiny, small

    # quotients near the smallest normal and in the subnormal range
    targets = [((1 << p) - 1, emin - fb - 1), ((1 << (p + 1)) - 1, emin - fb - 2),
               ((1 << (p + 1)) - 3, emin - fb - 2), (1, emin), ((1 << fb) - 1, emin - fb),
               (1, emin - fb), (1, emin - fb - 1), (3, emin - fb - 2), (1, emin - fb - 2),
               (3, emin - fb - 1), ((1 << (p + 1)) + 1, emin - p)]
    for numerator, scale in targets:
        for _ in range(max(reps // 10, 2)):
            divisor = random_significand(fmt, rng)
            sb = rng.randrange(0, 60)
            b = from_integer(fmt, sign(), divisor, sb - fb)
            for a in neighbours(fmt, sign(), numerator * divisor, scale + sb - fb):
                yield "underflow", a, b
    for _ in range(reps):
        a = pack(fmt, sign(), rng.randrange(0, 40), rng.getrandbits(fb))
        b = pack(fmt, sign(), rng.randrange(2 * emax - 40, 2 * emax + 1), rng.getrandbits(fb))
        yield "underflow_deep", a, b

    # quotients near and past the largest finite value
    targets = [((1 << (p + 1)) - 1, emax - fb - 1), ((1 << p) - 1, emax - fb), (1, emax + 1),
               ((1 << (p + 1)) + 1, emax - p + 1), ((1 << (p + 1)) - 3, emax - fb - 1)]
    for numerator, scale in targets:
        for _ in range(max(reps // 10, 2)):
            divisor = random_significand(fmt, rng)
            sb = rng.randrange(-60, 0)
            b = from_integer(fmt, sign(), divisor, sb - fb)
            for a in neighbours(fmt, sign(), numerator * divisor, scale + sb - fb):
                yield "overflow", a, b
    for _ in range(reps):
        a = pack(fmt, sign(), rng.randrange(2 * emax - 40, 2 * emax + 1), rng.getrandbits(fb))
        b = pack(fmt, sign(), rng.randrange(0, 40), rng.getrandbits(fb))
        yield "overflow_deep", a, b

    # leading five fraction bits of divisor and dividend
    for lead_b in range(32):
        for lead_a in range(32):
            for rest in ("random", "zeros", "ones"):
                divisor = random_significand(fmt, rng, lead_b, rest)
                dividend = random_significand(fmt, rng, lead_a)
                b = from_integer(fmt, sign(), divisor, near_one())
                a = from_integer(fmt, sign(), dividend, near_one())
                yield "leading_bits", a, b

    # quotients of repeated extreme digits, which hold the residual at its bounds, for every
    # leading pattern of the divisor
    for lead in range(32):
        for rest in ("random", "zeros", "ones"):
            for quotient in repeated_digits(fmt):
                divisor = random_significand(fmt, rng, lead, rest)
                sb = near_one()
                b = from_integer(fmt, sign(), divisor, sb - fb)
                scale = sb - fb - quotient.bit_length() + 1 + near_one()
                for a in neighbours(fmt, sign(), quotient * divisor, scale):
                    yield "extreme_digits", a, b

    # all-ones significands
    ones = (1 << p) - 1
    high = 1 << (p - 1)
    pairs = [(ones, ones), (ones, high), (high, ones), (ones, ones - 1), (ones - 1, ones),
             (high, high + 1), (high + 1, high), (ones, ones - 2)]
    for x, y in pairs:
        for _ in range(max(reps // 20, 2)):
            yield "all_ones", from_integer(fmt, sign(), x, near_one()), \
                from_integer(fmt, sign(), y, near_one())
    for _ in range(max(reps // 4, 4)):
        maxsub = pack(fmt, sign(), 0, (1 << fb) - 1)
        other = pack(fmt, sign(), rng.randrange(1, 2 * emax), (1 << fb) - 1)
        yield "all_ones", maxsub, other
        yield "all_ones", other, maxsub
        yield "all_ones", other, pack(fmt, sign(), rng.randrange(1, 2 * emax), rng.getrandbits(fb))


def sqrt_cases(fmt, rng, reps):
    """(class, a) for the square root, the operand unboxed."""
    p = precision(fmt)
    fb = FMT[fmt]["fbits"]
    emin, emax = exponent_limits(fmt)
    even = lambda: 2 * rng.randrange(-20, 20)

    # exact roots, and one unit off them
    for _ in range(reps):
        width = rng.randrange(1, p // 2 + 1)
        root = rng.getrandbits(width) | (1 << (width - 1)) | 1
        scale = even()
        a = from_integer(fmt, 0, root * root, scale)
        yield "exact", a
        for off in neighbours(fmt, 0, root * root * 2 + 1, scale - 1)[::3]:
            yield "exact_neighbour", off

    # within a unit of a midpoint
    for _ in range(reps):
        midpoint = (rng.getrandbits(p) | (1 << p)) | 1
        for a in neighbours(fmt, 0, midpoint * midpoint, even() - 2 * p):
            yield "midpoint", a

    # subnormal operands, every normalization shift
    for shift in range(fb):
        for _ in range(max(reps // 40, 1)):
            frac = (1 << (fb - 1 - shift)) | rng.getrandbits(fb - 1 - shift)
            yield "subnormal_operand", pack(fmt, 0, 0, frac)
            yield "subnormal_operand", pack(fmt, 0, 0, 1 << (fb - 1 - shift))

    # leading five fraction bits of the operand at both exponent parities, and of the root
    for lead in range(32):
        for parity in (0, 1):
            for rest in ("random", "zeros", "ones", "random", "random"):
                radicand = random_significand(fmt, rng, lead, rest)
                yield "leading_bits", from_integer(fmt, 0, radicand, even() + parity - fb)
        for _ in range(6):
            root = random_significand(fmt, rng, lead)
            for a in neighbours(fmt, 0, root * root, even() - 2 * fb)[1:3]:
                yield "root_leading_bits", a

    # roots of repeated extreme digits after every leading pattern
    for lead in range(32):
        for tail in repeated_digits(fmt):
            places = tail.bit_length() - 1
            root = (((1 << 5) | lead) << places) | (tail - (1 << places))
            for a in neighbours(fmt, 0, root * root, even() - 2 * (root.bit_length() - 1)):
                yield "root_extreme_digits", a

    # all-ones significands and the extremes of the range
    ones = (1 << p) - 1
    for value in (ones, ones - 1, 1 << (p - 1), (1 << (p - 1)) + 1):
        for exponent in (0, 1, emax, emax - 1, emin, emin + 1):
            yield "all_ones", from_integer(fmt, 0, value, exponent - fb)
    yield "all_ones", pack(fmt, 0, 0, (1 << fb) - 1)
    yield "all_ones", pack(fmt, 0, 2 * emax, (1 << fb) - 1)


def divider_specials(fmt):
    f = FMT[fmt]
    fb = f["fbits"]
    top = (1 << f["ebits"]) - 1
    bias = top >> 1
    quiet = 1 << (fb - 1)
    out = []
    for s in (0, 1):
        out += [pack(fmt, s, 0, 0), pack(fmt, s, top, 0), pack(fmt, s, top, quiet),
                pack(fmt, s, top, quiet | 1), pack(fmt, s, top, (1 << fb) - 1),
                pack(fmt, s, top, 1), pack(fmt, s, top, quiet - 1), pack(fmt, s, top, 0x2a5),
                pack(fmt, s, bias, 0), pack(fmt, s, 0, 1), pack(fmt, s, 0, (1 << fb) - 1),
                pack(fmt, s, 1, 0), pack(fmt, s, top - 1, (1 << fb) - 1),
                pack(fmt, s, bias + 3, 0x5 << (fb - 4))]
    return out


DIGIT_FAULTS = {
    0: [(0xc57d560a, 0xc197ffff), (0x3ffd5554, 0x4b17ffff), (0xc77d5555, 0xb617ffff)],
    1: [(0xc58faac155890d74, 0xc1f2ffffffffffff), (0x400faaaaaaaaaaaa, 0x4222ffffffffffff),
        (0xbe1faaaaaaaaaaaa, 0xbeb2ffffffffffff)],
}


def divider_cases(rng, count):
    reps = max(count // 50, 4)
    for fmt in (0, 1):
        box = (lambda v: v) if fmt == 1 else (lambda v: BOX | v)
        directed = [(k, "div", box(a), box(b)) for k, a, b in divide_cases(fmt, rng, reps)
                    if a is not None and b is not None]
        directed += [(k, "sqrt", box(a), box(a)) for k, a in sqrt_cases(fmt, rng, reps)
                     if a is not None]
        for n, (klass, name, a, b) in enumerate(directed):
            if klass.endswith(("leading_bits", "extreme_digits")):
                yield klass, name, fmt, n % 5, a, b
            else:
                for rm in range(5):
                    yield klass, name, fmt, rm, a, b

        # divisors just below 1.0011 with quotients of repeated digits 2
        for a, b in DIGIT_FAULTS[fmt]:
            for rm in range(5):
                yield "digit_faults", "div", fmt, rm, box(a), box(b)

        # specials against specials and against ordinary values, unboxed singles among them
        pool = [box(x) for x in divider_specials(fmt)]
        if fmt == 0:
            pool += [0x000000003f800000, 0x7fffffff3f800000, 0xfffffffe7f800001, 0]
        ordinary = [box(pack(fmt, s, (1 << (FMT[fmt]["ebits"] - 1)) + 2, 0x1234)) for s in (0, 1)]
        for i, x in enumerate(pool + ordinary):
            for j, y in enumerate(pool + ordinary):
                yield "special", "div", fmt, (i + j) % 5, x, y
        for x in pool + ordinary:
            for rm in range(5):
                yield "special", "sqrt", fmt, rm, x, x
        for rm in range(5):
            for s in (0, 1):
                negative = box(pack(fmt, 1, rng.randrange(0, 1 << FMT[fmt]["ebits"]) if s else 0,
                                    rng.getrandbits(FMT[fmt]["fbits"]) | 1))
                yield "special", "sqrt", fmt, rm, negative, negative

        # random operands, fixed seed
        specials_pool = specials(fmt)
        for n in range(count):
            for name in ("div", "sqrt"):
                if n % 2:
                    a = box(random_value(fmt, rng))
                    b = box(random_value(fmt, rng))
                else:
                    a = operand(fmt, rng, specials_pool)
                    b = operand(fmt, rng, specials_pool)
                if name == "sqrt" and n % 4 < 3:
                    a &= ~(1 << (FMT[fmt]["width"] - 1))
                yield "random", name, fmt, n % 5, a, b


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=300, help="random vectors per operation")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--divider", action="store_true",
                        help="divide and square-root cases only, directed and random")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    lines = []
    if args.divider:
        tally = {}
        stream = []
        for klass, name, fmt, rm, a, b in divider_cases(rng, args.count):
            key = (klass, name, FMT[fmt]["p"])
            tally[key] = tally.get(key, 0) + 1
            stream.append((name, fmt, 0, rm, a, b, 0))
        for (klass, name, p), number in sorted(tally.items()):
            print(f"{p} {name} {klass}: {number}")
    else:
        stream = cases(rng, args.count)
    for name, fmt, kind, rm, a, b, c in stream:
        expected, flags, int_dest = expect(name, fmt, rm, a, b, c, kind)
        field_rm, frm = rm, 0
        if name in ROUNDED and rng.random() < 0.2:
            field_rm, frm = 7, rm
        if name == "cvt_f_f":
            imm = (1 - fmt) << 2
        elif name in ("cvt_i_f", "cvt_f_i"):
            imm = kind | ((fmt if name == "cvt_i_f" else 0) << 2)
        else:
            imm = 0
        lines.append(f"{FU_OF[name]:x} {OPS[name]:x} {fmt:x} {imm:x} {field_rm:x} {frm:x} "
                     f"{int_dest:x} {a:016x} {b:016x} {c:016x} {expected:016x} {int(flags):x}\n")
    rng.shuffle(lines)
    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"{len(lines)}\n")
        out.writelines(lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
