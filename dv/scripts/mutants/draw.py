#!/usr/bin/env python3
"""Draw one-line RTL mutants across the unit sources into dv/mutants/table.tsv."""

import argparse
import hashlib
import pathlib
import re
import subprocess
import tempfile

TABLE = pathlib.Path("dv/mutants/table.tsv")
HEADER = ("# deliberate test bugs: each row is a one-line fault applied to a copy of the tree"
          " by dv/scripts/mutants/run.sh, never to the design itself")
COLUMNS = ["id", "file", "line", "old", "new", "test"]
NOT_UNITS = {"common", "if", "pkg", "core"}

CONTROL = re.compile(r"^\s*(end\s+else\s+if|else\s+if|if|case|unique\s+case|priority\s+case)\s*\(|"
                     r"\b\w*state\w*\s*<?=[^=]")
DATA = re.compile(r"^\s*assign\s|^\s*[\w\[\]\.:+ ]+\s<?=[^=]")

# the fixed operator list, tried in turn from a place that depends on the line
OPERATORS = [
    ("swap == and !=", lambda t: swap(t, "==", "!=")),
    ("swap && and ||", lambda t: swap(t, "&&", "||")),
    ("swap & and |", lambda t: swap_single(t, "&", "|")),
    ("swap + and -", lambda t: swap(t, " + ", " - ")),
    ("swap < and >=", lambda t: swap(t, " < ", " >= ")),
    ("invert a condition", lambda t: invert_condition(t)),
    ("change a constant by one", lambda t: bump_constant(t)),
    ("drop a term", lambda t: drop_term(t)),
]


def swap(text, a, b):
    for old, new in ((a, b), (b, a)):
        if old in text:
            return text.replace(old, new, 1)
    return None


def swap_single(text, a, b):
    for old, new in ((a, b), (b, a)):
        match = re.search(r"(?<![%s])%s(?![%s=])" % (re.escape(old), re.escape(old), re.escape(old)), text)
        if match:
            return text[:match.start()] + new + text[match.end():]
    return None


def invert_condition(text):
    match = re.search(r"\b(if|case)\s*\((.*)\)", text)
    if match and match.group(1) == "if":
        return text[:match.start(2)] + "!(" + match.group(2) + ")" + text[match.end(2):]
    return None


def bump_constant(text):
    match = re.search(r"(\d+)'(b|d|h)([0-9a-fA-F_]+)", text)
    if match:
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base]) + 1
        value %= 1 << int(width)
        literal = "%s'%s%s" % (width, base, format(value, {"b": "b", "d": "d", "h": "x"}[base]))
        return text[:match.start()] + literal + text[match.end():]
    match = re.search(r"(?<![\w'])(\d+)(?![\w'])", text)
    if match:
        return text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]
    return None


def drop_term(text):
    match = re.search(r"\s*(&&|\|\||\^|&|\|)\s*[\w\.\[\]:']+(?=\s*[;)])", text)
    if match:
        return text[:match.start()] + text[match.end():]
    return None


def candidates():
    control, data = [], []
    for path in sorted(pathlib.Path("rtl").glob("*/*.sv")):
        if path.parent.name in NOT_UNITS:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or "\t" in code:
                continue
            row = "%s\t%d" % (path, number)
            if CONTROL.search(code):
                control.append(row)
            elif DATA.search(code):
                data.append(row)
    return control, data


def draw(rows, count, seed):
    # shuf reads its randomness from a fixed stream, so a draw repeats exactly
    stream = b"".join(hashlib.sha256(b"%s:%d" % (seed.encode(), i)).digest() for i in range(4096))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source.name],
                                input="\n".join(rows) + "\n", capture_output=True, text=True,
                                check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(path, number):
    text = pathlib.Path(path).read_text().splitlines()[number - 1]
    old = text.strip()
    start = number % len(OPERATORS)
    for k in range(len(OPERATORS)):
        new = OPERATORS[(start + k) % len(OPERATORS)][1](old)
        if new and new != old:
            return old, new
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows to add, half of them control")
    parser.add_argument("--seed", default="dogfish", help="seed of the draw")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()[2:] if line]
    taken = {(row[1], row[2]) for row in existing}
    next_id = 1 + max((int(row[0]) for row in existing), default=0)

    control, data = candidates()
    added = []
    for kind, rows, count in (("control", control, args.count // 2),
                              ("data", data, args.count - args.count // 2)):
        rows = [row for row in rows if tuple(row.split("\t")) not in taken]
        # draw more than needed, since a line may offer no operator
        picked = 0
        for row in draw(rows, len(rows), args.seed + kind):
            if picked == count:
                break
            path, number = row.split("\t")
            mutant = mutate(path, int(number))
            if mutant:
                added.append([str(next_id), path, number, mutant[0], mutant[1], ""])
                next_id += 1
                picked += 1
        if picked < count:
            raise SystemExit("only %d %s lines offer an operator, %d wanted" % (picked, kind, count))

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as table:
        table.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        for row in existing + added:
            table.write("\t".join(row) + "\n")
    print("%d rows added to %s" % (len(added), TABLE))


if __name__ == "__main__":
    main()
