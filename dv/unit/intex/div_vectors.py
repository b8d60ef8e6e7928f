#!/usr/bin/env python3
"""Integer divide vectors for tb_intex, expected values by Python integer arithmetic.

Divisors sit at the edges of the 16 intervals that pick the divider's digit thresholds
(the four bits below the leading one, then all ones or all zeros), and at the top of
interval 2 (00101, then ones) for every length of the run of ones. Each quotient holds a
run of 01 pairs, which keeps the radix-4 digits at 2 or -2, and a few random bits after
it, so that a digit chosen outside its bounds has steps left to reach the result.
"""
import argparse
import random

OPS = ("DIV", "DIVU", "REM", "REMU", "DIVW", "DIVUW", "REMW", "REMUW")
MASK64 = (1 << 64) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def truncated(a, b):
    quotient = abs(a) // abs(b)
    return -quotient if (a < 0) != (b < 0) else quotient


def expected(op, a, b):
    word = op.endswith("W")
    bits = 32 if word else 64
    is_signed = op in ("DIV", "REM", "DIVW", "REMW")
    x = signed(a, bits) if is_signed else a & ((1 << bits) - 1)
    y = signed(b, bits) if is_signed else b & ((1 << bits) - 1)
    remainder = op.startswith("REM")
    if y == 0:
        result = x if remainder else -1
    elif is_signed and x == -(1 << (bits - 1)) and y == -1:
        result = 0 if remainder else x
    else:
        quotient = truncated(x, y)
        result = x - quotient * y if remainder else quotient
    if word:
        result = signed(result, 32)
    return result & MASK64


def divisors(bits, rng):
    """magnitudes below 2^bits at the edges of every index interval"""
    values = set()
    for lead in (bits - 1, bits - 2, bits - 9, bits // 2 + 3, 12, 10, 9, 8, 7):
        for interval in range(16):
            below = lead - 4
            base = (1 << lead) | (interval << below)
            values.add(base | ((1 << below) - 1))
            values.add(base)
        # top of interval 2: 00101 and then ones, run lengths up to the full width
        below = lead - 5
        for ones in range(0, below + 1):
            values.add((1 << lead) | (0b00101 << below) | (((1 << ones) - 1) << (below - ones)))
        values.add((1 << lead) | (0b00101 << below) | rng.getrandbits(below))
    return sorted(values)


def quotients(room, rng, count):
    values = []
    for _ in range(count):
        tail = rng.randrange(4, 11)
        run = rng.randrange(8, 24)
        length = rng.randrange(max(2, room - 3), room + 1) if room >= 2 else 0
        if length < tail + 4:
            values.append(rng.getrandbits(max(length, 1)) | 1)
            continue
        run = min(run, length - tail - 1)
        head = length - tail - run
        text = "1" + format(rng.getrandbits(head - 1), "b").zfill(head - 1) if head > 1 else "1"
        text += ("01" * run)[:run] + format(rng.getrandbits(tail), "b").zfill(tail)
        values.append(int(text[:length], 2))
    return values


def vectors(rng, count):
    cases = []
    for bits in (64, 32):
        ops = OPS[:4] if bits == 64 else OPS[4:]
        for divisor in divisors(bits, rng):
            # signed operands leave one bit less for the magnitudes
            for op in ops:
                is_signed = op in ("DIV", "REM", "DIVW", "REMW")
                width = bits - 1 if is_signed else bits
                if divisor >> (width - 1) and is_signed:
                    continue
                room = width - divisor.bit_length()
                for quotient in quotients(room, rng, 4 if bits == 64 else 24):
                    remainder = rng.choice((0, 1, divisor >> 1, divisor - 1, rng.randrange(divisor)))
                    dividend = quotient * divisor + remainder
                    if dividend >> width:
                        continue
                    a = dividend
                    b = divisor
                    if is_signed:
                        a = -a if rng.getrandbits(1) else a
                        b = -b if rng.getrandbits(1) else b
                    a &= MASK64
                    b &= MASK64
                    if bits == 32:
                        # the upper halves of W operands are ignored
                        a = (a & 0xFFFFFFFF) | (rng.getrandbits(32) << 32)
                        b = (b & 0xFFFFFFFF) | (rng.getrandbits(32) << 32)
                    cases.append((op, a, b))
    rng.shuffle(cases)
    cases = cases[:count]

    # division by zero and signed overflow
    for op in OPS:
        bits = 32 if op.endswith("W") else 64
        cases.append((op, rng.getrandbits(64), 0))
        cases.append((op, 1 << (bits - 1), MASK64))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=30000)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cases = vectors(rng, args.count)
    with open(args.output, "w") as out:
        out.write(f"{len(cases)}\n")
        for op, a, b in cases:
            out.write(f"{OPS.index(op)} {a:016x} {b:016x} {expected(op, a, b):016x}\n")


if __name__ == "__main__":
    main()
