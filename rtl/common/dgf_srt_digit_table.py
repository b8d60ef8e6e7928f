#!/usr/bin/env python3
"""Thresholds of dgf_srt_digit, radix 4, digits -2..2, redundancy 2/3.

The estimate is the sum of the two carry-save words of 4w, each truncated to 1/32, so it
lies in (y - 2, y] where y is 4w in units of 1/32. Digit k is taken for an estimate of at
least m[k] (k = -1, 0, 1, 2). Each m[k] must keep both neighbours inside their bounds:

  division by d:   (k - 2/3) d  <=  4w  <=  (k + 2/3) d
  square root:     the same with the partial root S for d, plus (k -+ 2/3)^2 u / 2,
                   the residual being halved and u = 4^-j the weight of digit j >= 2

The index is the four bits below the leading one of d or S, and S = 1 falls in the top
interval. A partial root before digit j is a multiple of 4^-(j-1) within [1/2, 1], and the
root itself stays in [1/2, 1), which leaves some bounds out of reach in the first steps.
Those steps are enumerated exactly and the later ones taken over the whole interval.

Every threshold is placed where its least distance to its bounds, over both uses, is
greatest. Run with --check FILE to measure the table in FILE instead of printing one.
"""
import argparse
import math
import re
from fractions import Fraction as F

RHO = F(2, 3)
UNIT = 32
INTERVALS = 16
DIGITS = (-1, 0, 1, 2)
NAMES = ("MinusOne", "Zero", "PlusOne", "PlusTwo")
EXACT_STEPS = 7
ROOT_STEPS = 28


def low_bound(k, d, u):
    c = k - RHO
    return (c * d + c * c * u / 2) * UNIT


def high_bound(k, d, u):
    c = k + RHO
    return (c * d + c * c * u / 2) * UNIT


def interval(index):
    low = F(1, 2) + F(index, 32)
    return low, low + F(1, 32)


def division_window(index, k):
    low, high = interval(index)
    least = max(low_bound(k, d, F(0)) for d in (low, high))
    most = min(high_bound(k - 1, d, F(0)) - 1 for d in (low, high))
    return least, most


def root_window(index, k):
    low, high = interval(index)
    least = -math.inf
    most = math.inf

    # early steps: every partial root on its grid, and only the residuals it can reach
    for j in range(2, EXACT_STEPS + 1):
        u = F(1, 4**j)
        grid = 4 * u
        root = math.ceil(low / grid) * grid
        while root < high or (index == INTERVALS - 1 and root == high):
            final_low = max(F(1, 2), root - RHO * grid)
            final_high = min(F(1), root + RHO * grid)
            reach_low = UNIT * 2 * (final_low**2 - root**2) / grid
            reach_high = UNIT * 2 * (final_high**2 - root**2) / grid
            if reach_low < low_bound(k, root, u):
                least = max(least, low_bound(k, root, u))
            if reach_high > high_bound(k - 1, root, u):
                most = min(most, high_bound(k - 1, root, u) - 1)
            root += grid

    # later steps: any root in the interval, u from 4^-(EXACT_STEPS + 1) down to zero
    u = F(1, 4 ** (EXACT_STEPS + 1))
    for root in (low, high):
        for weight in (u, F(0)):
            least = max(least, low_bound(k, root, weight))
            most = min(most, high_bound(k - 1, root, weight) - 1)
    return least, most


def windows(index, k):
    return {"division": division_window(index, k), "root": root_window(index, k)}


def margin(m, window):
    least, most = window
    return min(m - least, most - m)


def best(index, k):
    spans = windows(index, k).values()
    least = max(span[0] for span in spans)
    most = min(span[1] for span in spans)
    choices = range(math.ceil(least), math.floor(most) + 1)
    if not choices:
        raise ValueError(f"no threshold for digit {k} in interval {index}")
    return max(choices, key=lambda m: min(margin(m, span) for span in spans))


def read_table(path):
    text = open(path).read()
    table = []
    for name in NAMES:
        body = re.search(name + r"\[\d+\] = '\{(.*?)\};", text, re.S).group(1)
        table.append([int(value) for value in re.findall(r"-?\d+", body)])
    return table


def check(table):
    worst = math.inf
    failures = 0
    for slot, k in enumerate(DIGITS):
        for index in range(INTERVALS):
            m = table[slot][index]
            for use, window in windows(index, k).items():
                distance = margin(m, window)
                worst = min(worst, distance)
                if distance < 0:
                    failures += 1
                    print(f"digit {k:+d} interval {index:2d} {use}: {m} outside "
                          f"[{float(window[0]):.3f}, {float(window[1]):.3f}]")
    print(f"{failures} thresholds out of bounds, least margin {float(worst):.3f} / 32")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", metavar="FILE")
    args = parser.parse_args()
    if args.check:
        raise SystemExit(1 if check(read_table(args.check)) else 0)
    for slot, k in enumerate(DIGITS):
        values = ",\n".join(f"      {best(index, k)}" for index in range(INTERVALS))
        print(f"  localparam threshold_t {NAMES[slot]}[{INTERVALS}] = '{{\n{values}\n  }};")


if __name__ == "__main__":
    main()
