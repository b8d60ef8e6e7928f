#!/usr/bin/env python3
"""Compare the reference model's FP routines with Berkeley SoftFloat.

Vectors are drawn from special values (zeros, subnormals, normal limits,
infinities, quiet and signalling NaNs), values at the overflow and underflow
boundaries, few-bit significands that produce exact ties, and random bit
patterns, for every rounding mode. Expected results and flags come from
softfloatpy. fmin, fmax and fclass, which SoftFloat lacks, are computed here
from the ISA definition using SoftFloat's comparisons.
"""

import argparse
import random
import subprocess
import sys

import softfloatpy as sf

MODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG,
         sf.RoundingMode.MIN, sf.RoundingMode.MAX,
         sf.RoundingMode.NEAR_MAX_MAG]

FORMATS = {
    "s": dict(width=32, exp_bits=8, frac_bits=23, cls=sf.Float32, qnan=0x7fc00000),
    "d": dict(width=64, exp_bits=11, frac_bits=52, cls=sf.Float64,
              qnan=0x7ff8000000000000),
}


def pack(fmt, sign, exponent, frac):
    f = FORMATS[fmt]
    return (sign << (f["width"] - 1)) | (exponent << f["frac_bits"]) | frac


def specials(fmt):
    f = FORMATS[fmt]
    top = (1 << f["exp_bits"]) - 1
    fb = f["frac_bits"]
    bias = top >> 1
    values = []
    for sign in (0, 1):
        values += [
            pack(fmt, sign, 0, 0),
            pack(fmt, sign, 0, 1),
            pack(fmt, sign, 0, (1 << fb) - 1),
            pack(fmt, sign, 0, 1 << (fb - 1)),
            pack(fmt, sign, 1, 0),
            pack(fmt, sign, 1, 1),
            pack(fmt, sign, bias, 0),
            pack(fmt, sign, bias, 1 << (fb - 1)),
            pack(fmt, sign, bias, 1),
            pack(fmt, sign, bias - 1, (1 << fb) - 1),
            pack(fmt, sign, bias + 1, 1 << (fb - 2)),
            pack(fmt, sign, top - 1, (1 << fb) - 1),
            pack(fmt, sign, top - 1, 0),
            pack(fmt, sign, top, 0),
            pack(fmt, sign, top, 1 << (fb - 1)),
            pack(fmt, sign, top, 1),
            pack(fmt, sign, top, (1 << (fb - 1)) | 5),
            pack(fmt, sign, bias + 31, 0),
            pack(fmt, sign, bias + 63, (1 << fb) - 1),
            pack(fmt, sign, bias + 64, 0),
            pack(fmt, sign, bias + 30, (1 << fb) - 1),
        ]
    return values


def random_value(fmt, rng):
    f = FORMATS[fmt]
    top = (1 << f["exp_bits"]) - 1
    bias = top >> 1
    fb = f["frac_bits"]
    choice = rng.random()
    if choice < 0.15:
        return rng.getrandbits(f["width"])
    if choice < 0.3:
        exponent = rng.choice([0, 1, 2, fb, fb + 1, top - 2, top - 1])
    elif choice < 0.45:
        exponent = rng.randrange(bias - 80, bias + 80)
    else:
        exponent = rng.randrange(bias - 6, bias + 6)
    if rng.random() < 0.5:
        frac = 0
        for _ in range(rng.randrange(1, 4)):
            frac |= 1 << rng.randrange(fb)
    else:
        frac = rng.getrandbits(fb)
    return pack(fmt, rng.getrandbits(1), exponent, frac)


def to_float(fmt, bits):
    f = FORMATS[fmt]
    return f["cls"].from_bytes(bits.to_bytes(f["width"] // 8, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(fmt, bits):
    f = FORMATS[fmt]
    e = (bits >> f["frac_bits"]) & ((1 << f["exp_bits"]) - 1)
    return e == (1 << f["exp_bits"]) - 1 and bits & ((1 << f["frac_bits"]) - 1)


def is_snan(fmt, bits):
    f = FORMATS[fmt]
    return is_nan(fmt, bits) and not (bits >> (f["frac_bits"] - 1)) & 1


def expected_min_max(fmt, a, b, want_max):
    flags = 0
    if is_snan(fmt, a) or is_snan(fmt, b):
        flags = 16
    if is_nan(fmt, a) and is_nan(fmt, b):
        return FORMATS[fmt]["qnan"], flags
    if is_nan(fmt, a):
        return b, flags
    if is_nan(fmt, b):
        return a, flags
    fa, fb = to_float(fmt, a), to_float(fmt, b)
    sign = 1 << (FORMATS[fmt]["width"] - 1)
    p = "f32" if fmt == "s" else "f64"
    lt = getattr(sf, f"{p}_lt_quiet")(fa, fb)
    eq = getattr(sf, f"{p}_eq")(fa, fb)
    if eq and (a & ~sign) == 0 and (b & ~sign) == 0:
        negative = (a & b & sign) if want_max else ((a | b) & sign)
        return (sign if negative else 0), flags
    if want_max:
        return (b if lt else a), flags
    return (a if lt else b), flags


def expected_class(fmt, a):
    f = FORMATS[fmt]
    sign = a >> (f["width"] - 1)
    e = (a >> f["frac_bits"]) & ((1 << f["exp_bits"]) - 1)
    frac = a & ((1 << f["frac_bits"]) - 1)
    top = (1 << f["exp_bits"]) - 1
    if e == top and frac:
        return (1 << 9) if frac >> (f["frac_bits"] - 1) else (1 << 8)
    if e == top:
        return 1 if sign else 1 << 7
    if e == 0 and frac == 0:
        return 1 << 3 if sign else 1 << 4
    if e == 0:
        return 1 << 2 if sign else 1 << 5
    return 1 << 1 if sign else 1 << 6


def sign_extend32(value):
    value &= 0xffffffff
    return value | 0xffffffff00000000 if value >> 31 else value


def expected(op, fmt, rm, a, b, c):
    """Returns (result, flags) from SoftFloat."""
    if op in ("min", "max"):
        return expected_min_max(fmt, a, b, op == "max")
    if op == "class":
        return expected_class(fmt, a), 0
    sf.set_rounding_mode(MODES[rm])
    sf.set_exception_flags(0)
    mode = MODES[rm]
    p = "f32" if fmt == "s" else "f64"
    if op in ("add", "sub", "mul", "div"):
        r = bits_of(getattr(sf, f"{p}_{op}")(to_float(fmt, a), to_float(fmt, b)))
    elif op == "sqrt":
        r = bits_of(getattr(sf, f"{p}_sqrt")(to_float(fmt, a)))
    elif op == "fma":
        r = bits_of(getattr(sf, f"{p}_mul_add")(to_float(fmt, a), to_float(fmt, b),
                                                to_float(fmt, c)))
    elif op == "eq":
        r = int(getattr(sf, f"{p}_eq")(to_float(fmt, a), to_float(fmt, b)))
    elif op == "lt":
        r = int(getattr(sf, f"{p}_lt")(to_float(fmt, a), to_float(fmt, b)))
    elif op == "le":
        r = int(getattr(sf, f"{p}_le")(to_float(fmt, a), to_float(fmt, b)))
    elif op.startswith("f2i."):
        kind = {"w": "i32", "wu": "ui32", "l": "i64", "lu": "ui64"}[op[4:]]
        value = getattr(sf, f"{p}_to_{kind}")(to_float(fmt, a), mode, True)
        r = value.to_int() & 0xffffffffffffffff
        if kind.endswith("32"):
            r = sign_extend32(r)
    elif op.startswith("i2f."):
        kind = {"w": "i32", "wu": "ui32", "l": "i64", "lu": "ui64"}[op[4:]]
        cls = {"i32": sf.Int32, "ui32": sf.UInt32, "i64": sf.Int64,
               "ui64": sf.UInt64}[kind]
        width = 32 if kind.endswith("32") else 64
        raw = a & ((1 << width) - 1)
        if kind.startswith("i") and raw >> (width - 1):
            raw -= 1 << width
        r = bits_of(getattr(sf, f"{kind}_to_{p}")(cls.from_int(raw)))
    elif op == "d2s":
        r = bits_of(sf.f64_to_f32(to_float("d", a)))
    elif op == "s2d":
        r = bits_of(sf.f32_to_f64(to_float("s", a)))
    else:
        raise ValueError(op)
    return r, int(sf.get_exception_flags())


def random_int(rng):
    choice = rng.random()
    if choice < 0.3:
        return rng.getrandbits(64)
    if choice < 0.6:
        return rng.getrandbits(rng.randrange(1, 64))
    edges = [0, 1, 0x7fffffff, 0x80000000, 0xffffffff, 0x100000000,
             0x7fffffffffffffff, 0x8000000000000000, 0xffffffffffffffff,
             0xffffffff80000000, (1 << 53) + 1, (1 << 24) + 1, (1 << 54) - 1]
    return rng.choice(edges) ^ (rng.getrandbits(2) if rng.random() < 0.5 else 0)


def vectors(rng, count):
    binary = ["add", "sub", "mul", "div", "min", "max", "eq", "lt", "le"]
    for fmt in ("s", "d"):
        special = specials(fmt)
        for rm in range(5):
            for op in binary:
                if rm and op in ("min", "max", "eq", "lt", "le"):
                    continue
                for a in special:
                    for b in special:
                        yield op, fmt, rm, a, b, 0
                for _ in range(count):
                    yield (op, fmt, rm, random_value(fmt, rng),
                           random_value(fmt, rng), 0)
            for a in special:
                yield "sqrt", fmt, rm, a, 0, 0
                if rm == 0:
                    yield "class", fmt, rm, a, 0, 0
                for op in ("f2i.w", "f2i.wu", "f2i.l", "f2i.lu"):
                    yield op, fmt, rm, a, 0, 0
            for _ in range(count):
                yield "sqrt", fmt, rm, random_value(fmt, rng), 0, 0
                for op in ("f2i.w", "f2i.wu", "f2i.l", "f2i.lu"):
                    yield op, fmt, rm, random_value(fmt, rng), 0, 0
                for op in ("i2f.w", "i2f.wu", "i2f.l", "i2f.lu"):
                    yield op, fmt, rm, random_int(rng), 0, 0
            for _ in range(count * 4):
                pick = [rng.choice(special) if rng.random() < 0.3 else
                        random_value(fmt, rng) for _ in range(3)]
                yield ("fma", fmt, rm, *pick)
            for a in special:
                for b in special[::3]:
                    yield "fma", fmt, rm, a, b, rng.choice(special)
        for rm in range(5):
            if fmt == "d":
                for a in special:
                    yield "d2s", "d", rm, a, 0, 0
                for _ in range(count):
                    yield "d2s", "d", rm, random_value("d", rng), 0, 0
            else:
                for a in special:
                    yield "s2d", "s", rm, a, 0, 0
                for _ in range(count // 4):
                    yield "s2d", "s", rm, random_value("s", rng), 0, 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tester", help="the model's FP test program")
    parser.add_argument("--count", type=int, default=400,
                        help="random vectors per operation and mode")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--show", type=int, default=10,
                        help="mismatches to print")
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    cases = list(vectors(rng, args.count))
    text = "".join(f"{op} {fmt} {rm} {a:x} {b:x} {c:x}\n"
                   for op, fmt, rm, a, b, c in cases)
    run = subprocess.run([args.tester], input=text, capture_output=True,
                         text=True, check=False)
    lines = run.stdout.splitlines()
    if len(lines) != len(cases):
        print(f"model printed {len(lines)} results for {len(cases)} vectors")
        print(f"0 passed, {len(cases)} failed")
        return 1

    passed = failed = 0
    for (op, fmt, rm, a, b, c), line in zip(cases, lines):
        want, want_flags = expected(op, fmt, rm, a, b, c)
        fields = line.split()
        try:
            got, got_flags = int(fields[0], 16), int(fields[1], 16)
        except (ValueError, IndexError):
            got, got_flags = None, None
        if got == want and got_flags == want_flags:
            passed += 1
            continue
        failed += 1
        if failed <= args.show:
            print(f"mismatch {op}.{fmt} rm={rm} a={a:x} b={b:x} c={c:x}: "
                  f"model {line.strip()} expected {want:x} {want_flags:x}")
    if run.returncode != 0 and failed == 0:
        print(f"model test program exited with {run.returncode}")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
