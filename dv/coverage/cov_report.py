#!/usr/bin/env python3

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

TARGET_PERCENT = 90.0
LINE_KINDS = {"line"}
BRANCH_KINDS = {"branch"}
COVER_KINDS = {"user"}
KNOWN_KINDS = LINE_KINDS | BRANCH_KINDS | COVER_KINDS
COVER_STATEMENT = re.compile(r"\bcover\s+property\b|\bcovergroup\b")
CASE_OPEN = re.compile(r"\bcase[zx]?\s*\((.*)\)")
DEFAULT_ARM = re.compile(r"\s*default\s*:")


class MeasureError(Exception):
    pass


class Point:
    def __init__(self, fields, count):
        self.file = os.path.normpath(fields.get("f", ""))
        self.kind = fields.get("t", "")
        self.comment = fields.get("o", "")
        self.hier = fields.get("h", "")
        self.count = count
        try:
            self.line = int(fields.get("l", ""))
        except ValueError as error:
            raise MeasureError(f"point without a line number: {fields}") from error
        self.column = fields.get("n", "")
        self.lines = parse_range(fields.get("S", ""), self.line)
        self.excluded_by = None

    def key(self):
        return (self.file, self.line, self.column, self.kind, self.comment)


def parse_range(text, first):
    lines = set()
    if not text:
        return {first}
    for part in text.split(","):
        bounds = part.split("-")
        try:
            low = int(bounds[0])
            high = int(bounds[-1])
        except ValueError as error:
            raise MeasureError(f"line range {text!r} does not parse") from error
        lines.update(range(low, high + 1))
    return lines


def read_points(path):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise MeasureError(f"{path}:{number}: line does not parse")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            point = Point(fields, int(match.group(2)))
            # one point per source location, summed over instances and parameter sets
            if point.key() in points:
                merged = points[point.key()]
                merged.count += point.count
                merged.lines |= point.lines
            else:
                points[point.key()] = point
    if not points:
        raise MeasureError(f"{path} holds no coverage points")
    return list(points.values())


class Exclusion:
    def __init__(self, origin, path_glob, kind, pattern, reason):
        self.origin = origin
        self.path_glob = path_glob
        self.kind = kind
        self.reason = reason
        self.text = " ".join(pattern.split())
        self.pattern = None
        if kind != "default":
            try:
                self.pattern = re.compile(pattern)
            except re.error as error:
                raise MeasureError(f"{origin}: bad pattern {pattern!r}: {error}") from error
        self.matched = 0

    def applies(self, point, sources):
        if not fnmatch.fnmatch(point.file, self.path_glob):
            return False
        if self.kind == "default":
            for text, first, last in sources.default_arms(point.file):
                if first <= point.line <= last and text == self.text:
                    return True
            return False
        if self.kind == "cover":
            if point.kind not in COVER_KINDS:
                return False
        elif self.kind != point.kind:
            return False
        return self.pattern.search(sources.line(point.file, point.line)) is not None


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            origin = f"{path}:{number}"
            if len(fields) != 4 or not all(fields):
                raise MeasureError(f"{origin}: needs a path, a kind, a pattern and a reason")
            if fields[1] not in ("default", "line", "branch", "cover"):
                raise MeasureError(f"{origin}: kind must be default, line, branch or cover")
            exclusions.append(Exclusion(origin, *fields))
    return exclusions


class Sources:
    def __init__(self, root):
        self.root = root
        self.cache = {}

    def line(self, path, number):
        if path not in self.cache:
            full = os.path.join(self.root, path)
            try:
                with open(full, encoding="utf-8", errors="replace") as handle:
                    self.cache[path] = handle.read().split("\n")
            except OSError as error:
                raise MeasureError(f"cannot read {path}: {error}") from error
        text = self.cache[path]
        if number < 1 or number > len(text):
            raise MeasureError(f"{path}:{number}: no such line")
        return text[number - 1]

    def default_arms(self, path):
        """Each default arm as its text, "case (subject) default: ...", with its
        first and last line."""
        key = ("arms", path)
        if key not in self.cache:
            arms = []
            stack = []
            for number, text in enumerate(self.text(path), 1):
                code = strip_comment(text)
                opened = CASE_OPEN.search(code)
                if opened:
                    stack.append([opened.group(1).strip(), None])
                if stack and DEFAULT_ARM.match(code):
                    stack[-1][1] = number
                if re.search(r"\bendcase\b", code) and stack:
                    subject, default_line = stack.pop()
                    if default_line is not None:
                        last = number - 1 if number > default_line else number
                        body = " ".join(strip_comment(line).strip()
                                        for line in self.text(path)[default_line - 1:last])
                        text = " ".join(f"case ({subject}) {body}".split())
                        arms.append((text, default_line, last))
            self.cache[key] = arms
        return self.cache[key]

    def count_cover_statements(self, paths):
        total = 0
        for path in paths:
            for number in range(1, len(self.text(path)) + 1):
                if COVER_STATEMENT.search(strip_comment(self.line(path, number))):
                    total += 1
        return total

    def text(self, path):
        self.line(path, 1)
        return self.cache[path]


def strip_comment(text):
    return text.split("//", 1)[0]


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "(top)"


def percent(hit, total):
    return 100.0 * hit / total if total else None


def show(hit, total):
    value = percent(hit, total)
    if value is None:
        return f"{'-':>7} {'0/0':>11}"
    return f"{value:6.1f}% {f'{hit}/{total}':>11}"


def summarize(points, rtl_prefix):
    """Line figure: source lines of the statement blocks and case items, a line
    covered when every block on it ran. Branch figure: each arm of every if
    and ?: counted once."""
    lines = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    branches = defaultdict(lambda: [0, 0])
    excluded = defaultdict(lambda: [0, 0])
    for point in points:
        if not point.file.startswith(rtl_prefix) or point.kind not in LINE_KINDS | BRANCH_KINDS:
            continue
        unit = unit_of(point.file)
        if point.excluded_by is not None:
            excluded[unit][0 if point.kind in LINE_KINDS else 1] += 1
            continue
        if point.kind in LINE_KINDS:
            for number in point.lines:
                entry = lines[unit][(point.file, number)]
                entry[0] += 1
                entry[1] += 1 if point.count > 0 else 0
        else:
            branches[unit][0] += 1
            branches[unit][1] += 1 if point.count > 0 else 0
    table = {}
    for unit in sorted(set(lines) | set(branches) | set(excluded)):
        line_total = len(lines[unit])
        line_hit = sum(1 for blocks, ran in lines[unit].values() if blocks == ran)
        table[unit] = (line_hit, line_total, branches[unit][1], branches[unit][0], excluded[unit])
    return table, lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--testbench-sources", nargs="*", default=[],
                        help="testbench and checker files whose cover statements are counted")
    parser.add_argument("--rtl-sources", nargs="*", default=[],
                        help="RTL files of the build, so that a unit without points is listed")
    parser.add_argument("--missed", help="write the uncovered lines, arms and cover points here")
    args = parser.parse_args()

    try:
        points = read_points(args.coverage)
        exclusions = read_exclusions(args.exclusions)
        sources = Sources(args.root)

        unknown = sorted({point.kind for point in points} - KNOWN_KINDS)
        if unknown:
            raise MeasureError(f"coverage kinds not summed here: {', '.join(unknown)}")

        for point in points:
            if point.kind in COVER_KINDS:
                if point.file.startswith(args.rtl):
                    continue
            elif not point.file.startswith(args.rtl) or point.kind not in LINE_KINDS | BRANCH_KINDS:
                continue
            for exclusion in exclusions:
                if exclusion.applies(point, sources):
                    point.excluded_by = exclusion
                    exclusion.matched += 1
                    break
        # an excluded point that ran disproves its reason
        reached = sorted({f"{point.excluded_by.origin} ({point.file}:{point.line})"
                          for point in points if point.excluded_by and point.count > 0})
        if reached:
            raise MeasureError(f"excluded points that were reached: {', '.join(reached)}")
        stale = [exclusion.origin for exclusion in exclusions if exclusion.matched == 0]
        if stale:
            raise MeasureError(f"exclusions that match no point: {', '.join(stale)}")

        table, lines = summarize(points, args.rtl)
        for path in args.rtl_sources:
            table.setdefault(unit_of(os.path.normpath(path)), (0, 0, 0, 0, [0, 0]))
        table = dict(sorted(table.items()))
        if not any(entry[1] for entry in table.values()):
            raise MeasureError(f"no line points under {args.rtl}")
        if not any(entry[3] for entry in table.values()):
            raise MeasureError(f"no branch points under {args.rtl}")

        all_covers = [point for point in points if point.kind in COVER_KINDS]
        covers = [point for point in all_covers if point.excluded_by is None]
        excluded_covers = [point for point in all_covers if point.excluded_by is not None]
        expected = sources.count_cover_statements(args.testbench_sources)
        if not covers:
            raise MeasureError("no cover points in the data")
        if len(all_covers) < expected:
            raise MeasureError(f"{expected} cover statements in the testbench sources but "
                               f"only {len(all_covers)} cover points in the data")
    except (MeasureError, OSError) as error:
        print(f"coverage: cannot measure: {error}")
        return 2

    print(f"{'unit':<12} {'lines':>19} {'branches':>19}   excluded blocks and arms")
    line_hit = line_total = branch_hit = branch_total = 0
    excluded_blocks = excluded_arms = 0
    short_units = []
    for unit, (lh, lt, bh, bt, excluded) in table.items():
        print(f"{unit:<12} {show(lh, lt)} {show(bh, bt)}   {excluded[0]} {excluded[1]}")
        line_hit += lh
        line_total += lt
        branch_hit += bh
        branch_total += bt
        excluded_blocks += excluded[0]
        excluded_arms += excluded[1]
        for name, hit, total in (("lines", lh, lt), ("branches", bh, bt)):
            value = percent(hit, total)
            if value is not None and value < TARGET_PERCENT:
                short_units.append(f"{unit} {name}")
    print(f"{'total':<12} {show(line_hit, line_total)} {show(branch_hit, branch_total)}   "
          f"{excluded_blocks} {excluded_arms}")

    cover_hit = sum(1 for point in covers if point.count > 0)
    print(f"cover points {cover_hit}/{len(covers)} hit, {len(excluded_covers)} excluded")
    for point in sorted(covers, key=lambda p: (p.file, p.line)):
        if point.count == 0:
            print(f"  not hit: {point.file}:{point.line} {point.comment} ({point.hier})")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for unit in lines:
                for (path, number), (blocks, ran) in sorted(lines[unit].items()):
                    if blocks != ran:
                        text = sources.line(path, number).strip()
                        handle.write(f"line   {path}:{number}: {text}\n")
            for point in sorted(points, key=lambda p: (p.file, p.line)):
                if (point.file.startswith(args.rtl) and point.kind in BRANCH_KINDS
                        and point.excluded_by is None and point.count == 0):
                    text = sources.line(point.file, point.line).strip()
                    handle.write(f"branch {point.file}:{point.line} {point.comment}: {text}\n")
            for point in covers:
                if point.count == 0:
                    handle.write(f"cover  {point.file}:{point.line} {point.comment}\n")

    failures = []
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    if line_percent < TARGET_PERCENT:
        failures.append(f"lines {line_percent:.1f}%")
    if branch_percent < TARGET_PERCENT:
        failures.append(f"branches {branch_percent:.1f}%")
    if cover_hit < len(covers):
        failures.append(f"cover points {cover_hit}/{len(covers)}")
    if failures:
        print(f"coverage target of {TARGET_PERCENT:.0f}% NOT MET: {', '.join(failures)}")
    else:
        print(f"coverage target of {TARGET_PERCENT:.0f}% met")
    if short_units:
        print(f"units below {TARGET_PERCENT:.0f}%: {', '.join(short_units)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
