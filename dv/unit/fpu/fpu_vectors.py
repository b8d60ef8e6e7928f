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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=300, help="random vectors per operation")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    lines = []
    for name, fmt, kind, rm, a, b, c in cases(rng, args.count):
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
