#!/usr/bin/env python3
"""Checks each unit's synthesis result against syn/figures.tsv.

check_figures.py FIGURES SYNTH_DIR UNIT..: reads the result line of SYNTH_DIR/UNIT/synth.log,
prints one verdict a unit and exits 1 if any unit fails, has no row or no result.
"""
import re
import sys


def read_figures(path):
    figures = {}
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        unit, share, cells_miss, slack_miss = line.split()
        figures[unit] = (
            None if share == "-" else int(share),
            None if cells_miss == "-" else int(cells_miss),
            None if slack_miss == "-" else float(slack_miss),
        )
    return figures


def main():
    figures_path, synth_dir, *units = sys.argv[1:]
    figures = read_figures(figures_path)
    failed = 0
    for unit in units:
        try:
            log = open(f"{synth_dir}/{unit}/synth.log").read()
        except OSError:
            print(f"FAIL {unit}: no synthesis log")
            failed += 1
            continue
        result = re.search(r"^synthesis result: \S+ cells (\d+) macros \d+ worst_slack_ps (-?[\d.]+)$",
                           log, re.M)
        if unit not in figures or not result:
            print(f"FAIL {unit}: {'no result line' if unit in figures else 'no row in ' + figures_path}")
            failed += 1
            continue
        share, cells_miss, slack_miss = figures[unit]
        cells, slack = int(result.group(1)), float(result.group(2))
        cells_bound = share if cells_miss is None else cells_miss
        slack_bound = 0.0 if slack_miss is None else slack_miss
        faults = []
        if share is None and cells_miss is None:
            pass
        elif cells_miss is None and cells >= share:
            faults.append(f"{cells} cells, not under its share of {share}")
        elif cells_miss is not None and cells > cells_miss:
            faults.append(f"{cells} cells, above the {cells_miss} it was accepted at")
        if slack < slack_bound:
            faults.append(f"worst slack {slack} ps, below {slack_bound} ps")
        verdict = "FAIL" if faults else "pass"
        cells_note = f"bound {cells_bound}" if cells_bound is not None else "not checked, no share"
        detail = "; ".join(faults) if faults else (
            f"{cells} cells ({cells_note}), worst slack {slack} ps (bound {slack_bound})")
        print(f"{verdict} {unit}: {detail}")
        failed += bool(faults)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
