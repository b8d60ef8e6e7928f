#!/usr/bin/env python3
"""Dispatch slots of each kernel's measured window, from the four turns of make measure."""

import re
import sys

WIDTH = 4
TURNS = 4

# mhpmevent numbers of each turn, in the order its perf lines print them
TURN_EVENTS = [
    [30, 31, 32, 33, 47, 1],
    [34, 35, 36, 37, 38, 39],
    [40, 41, 42, 43, 44, 45],
    [46, 25, 16, 17, 7, 4],
]

FILLED = 30
COMMITTED = 47
MISPREDICTS = 1

# slot classes by event, as printed; filled comes first and every other class is a loss
CLASSES = [
    (30, "filled"),
    (31, "redirect"),
    (32, "empty"),
    (33, "rob"),
    (34, "alu0"),
    (35, "alu1"),
    (36, "alubr"),
    (37, "muldiv"),
    (38, "ld"),
    (39, "st"),
    (40, "fp0"),
    (41, "fp1"),
    (42, "lq"),
    (43, "sq"),
    (44, "regs"),
    (45, "ckpt"),
    (46, "records"),
]

PERF_LINE = re.compile(r"^perf (\d+): (\d+)$")


def read_turn(path):
    values = {}
    try:
        with open(path) as log:
            for line in log:
                match = PERF_LINE.match(line.strip())
                if match and int(match.group(1)) < 8:
                    values[int(match.group(1))] = int(match.group(2))
    except OSError as error:
        raise ValueError(f"cannot read {path}: {error}")
    if sorted(values) != list(range(8)):
        raise ValueError(f"{path} lacks perf lines 0 to 7")
    return values


def kernel_counts(directory, kernel):
    events = {}
    window = None
    for turn in range(TURNS):
        suffix = "" if turn == 0 else f".turn{turn}"
        values = read_turn(f"{directory}/{kernel}{suffix}.log")
        if window is None:
            window = (values[0], values[1])
        elif window != (values[0], values[1]):
            raise ValueError(f"turn {turn} ran {values[0]} cycles and {values[1]} instructions, "
                             f"turn 0 {window[0]} and {window[1]}")
        for index, event in enumerate(TURN_EVENTS[turn]):
            events[event] = values[2 + index]
    return window, events


def main():
    if len(sys.argv) < 3:
        print("FAIL slot breakdown: usage: slot_breakdown.py MEASURE_DIR KERNEL...")
        return 1
    directory = sys.argv[1]
    kernels = sys.argv[2:]
    names = [name for _, name in CLASSES]
    print("dispatch slots in each kernel's window, percent of four slots a cycle")
    print(f"{'kernel':<10} {'cycles':>8} {'ipc':>5} " + " ".join(f"{n:>7}" for n in names) +
          f" {'squash':>7} {'mpki':>6}")
    failed = False
    ranking = []
    for kernel in kernels:
        try:
            (cycles, instructions), events = kernel_counts(directory, kernel)
        except ValueError as error:
            print(f"FAIL {kernel}: {error}")
            failed = True
            continue
        slots = WIDTH * cycles
        total = sum(events[event] for event, _ in CLASSES)
        squashed = events[FILLED] - events[COMMITTED]
        shares = [100.0 * events[event] / slots for event, _ in CLASSES]
        print(f"{kernel:<10} {cycles:>8} {instructions / cycles:>5.2f} " +
              " ".join(f"{share:>7.1f}" for share in shares) +
              f" {100.0 * squashed / slots:>7.1f} {1000.0 * events[MISPREDICTS] / instructions:>6.1f}")
        if total != slots:
            print(f"FAIL {kernel}: the slot classes add up to {total}, not {slots} (four times "
                  f"{cycles} cycles)")
            failed = True
        if squashed < 0:
            print(f"FAIL {kernel}: {events[COMMITTED]} macro-ops committed but only "
                  f"{events[FILLED]} slots filled")
            failed = True
        losses = sorted(((events[event], name) for event, name in CLASSES[1:]), reverse=True)
        ranking.append((kernel, slots, losses[:3], squashed))
    print("largest losses, percent of slots (squashed slots are filled ones that did not commit)")
    for kernel, slots, losses, squashed in ranking:
        print(f"  {kernel:<10} " + ", ".join(f"{name} {100.0 * count / slots:.1f}"
                                             for count, name in losses) +
              f"; squashed {100.0 * squashed / slots:.1f}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
