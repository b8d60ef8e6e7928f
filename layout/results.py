#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

# flow logs in the order the stages run
STAGES = [
    ("netlist", ["1_1_yosys_canonicalize", "1_2_yosys", "1_synth"]),
    ("floorplan", ["2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
                   "2_4_floorplan_pdn"]),
    ("place", ["3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized",
               "3_5_place_dp"]),
    ("cts", ["4_1_cts"]),
    ("global_route", ["5_1_grt"]),
    ("detailed_route", ["5_2_route"]),
    ("fill", ["5_3_fillcell", "6_1_fill"]),
    ("report", ["6_report"]),
    ("gds", ["6_1_merge"]),
]


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def failed_stage(logs):
    last = None
    for stage, names in STAGES:
        for name in names:
            if (logs / f"{name}.log").is_file():
                last = stage
    return last or "netlist"


def metric(metrics, key):
    if key not in metrics:
        raise ReportError(f"no {key} in the final metrics")
    return float(metrics[key])


def signoff_values(text):
    values = {}
    match = re.search(r"^unrouted nets (\d+)$", text, re.M)
    if not match:
        raise ReportError("no unrouted net count in the signoff report")
    values["unrouted"] = int(match.group(1))

    sections = re.split(r"^corner (\S+) (max|min)$", text, flags=re.M)
    for index in range(1, len(sections), 3):
        corner, delay, body = sections[index], sections[index + 1], sections[index + 2]
        slacks = [float(slack) for slack in re.findall(r"^\S+\s+(-?[0-9.]+)\s*$", body, re.M)]
        if not slacks:
            raise ReportError(f"no slack for {corner} {delay} in the signoff report")
        kind = "setup" if delay == "max" else "hold"
        values[f"{kind}_{corner.lower()}"] = min(slacks)
    for key in ("setup_wc", "hold_bc", "setup_bc", "hold_wc"):
        if key not in values:
            raise ReportError(f"no {key} slack in the signoff report")
    return values


def collect(work, unit):
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT
    metrics = json.loads(read_text(logs / "6_report.json"))

    values = signoff_values(read_text(reports / "6_signoff.rpt"))
    cells = metric(metrics, "finish__design__instance__count__stdcell")
    taps = metrics.get("finish__design__instance__count__class:tap_cell", 0)
    values["cells"] = int(cells - float(taps))
    values["macros"] = int(metric(metrics, "finish__design__instance__count__macros"))
    values["core_area"] = metric(metrics, "finish__design__core__area")
    values["utilization"] = 100 * metric(metrics, "finish__design__instance__utilization")

    drc = read_text(reports / "6_drc.rpt")
    values["drc"] = len(re.findall(r"^violation type:", drc, re.M))

    wiring = re.search(r"^wiring faults (\d+)$", read_text(reports / "5_wiring.rpt"), re.M)
    if not wiring:
        raise ReportError("no fault count in the wiring report")
    values["wiring"] = int(wiring.group(1))
    return values


def read_proof(path, unit):
    if not path.is_file():
        return "fail", "-", "no proof of the routed netlist"
    match = re.match(r"^(\S+)\s+routed\s+(\d+)\s+(.+?)\s*$", path.read_text())
    if not match or match.group(1) != unit:
        return "fail", "-", f"unreadable proof result in {path}"
    if match.group(3) != "pass":
        return "fail", match.group(2), f"routed netlist not proved equal to the RTL ({match.group(3)})"
    return "pass", match.group(2), None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work")
    parser.add_argument("unit")
    parser.add_argument("--synth-status", type=int, required=True)
    parser.add_argument("--flow-status", type=int, default=1)
    parser.add_argument("--proof", required=True)
    parser.add_argument("--runtime", type=int, required=True)
    args = parser.parse_args()

    work = Path(args.work)
    logs = work / "logs" / PLATFORM / args.unit / VARIANT
    problems = []
    values = {}
    stage = "none"
    status = 0
    if args.synth_status != 0:
        stage = "synthesis"
    elif args.flow_status != 0:
        stage = failed_stage(logs)
        route_drc = work / "reports" / PLATFORM / args.unit / VARIANT / "5_route_drc.rpt"
        if route_drc.is_file():
            values["drc"] = len(re.findall(r"^violation type:", route_drc.read_text(), re.M))
    else:
        try:
            values = collect(work, args.unit)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"pnr error: {args.unit}: {error}", file=sys.stderr)
            problems.append(str(error))
            status = 1

    if stage != "none":
        problems.append(f"the flow stopped in {stage}")
    else:
        proof, proof_seconds, problem = read_proof(Path(args.proof), args.unit)
        values["proof"] = proof
        values["proof_s"] = proof_seconds
        if problem:
            problems.append(problem)
    for key, label in (("unrouted", "unrouted nets"), ("wiring", "wiring faults"),
                       ("drc", "router DRC violations")):
        if values.get(key, 0) > 0:
            problems.append(f"{values[key]} {label}")
    for key in ("setup_wc", "setup_bc", "hold_wc", "hold_bc"):
        if values.get(key, 0) < 0:
            kind, corner = key.split("_")
            problems.append(f"{kind} slack {values[key]:.1f} ps at {corner.upper()}")

    def show(key, form):
        return format(values[key], form) if key in values else "-"

    fields = [
        ("cells", show("cells", "d")),
        ("macros", show("macros", "d")),
        ("core_area_um2", show("core_area", ".0f")),
        ("utilization_pct", show("utilization", ".1f")),
        ("unrouted", show("unrouted", "d")),
        ("wiring_faults", show("wiring", "d")),
        ("drc", show("drc", "d")),
        ("setup_wc_ps", show("setup_wc", ".1f")),
        ("hold_bc_ps", show("hold_bc", ".1f")),
        ("setup_bc_ps", show("setup_bc", ".1f")),
        ("hold_wc_ps", show("hold_wc", ".1f")),
        ("proof", values.get("proof", "-")),
        ("proof_s", values.get("proof_s", "-")),
        ("runtime_s", str(args.runtime)),
        ("failed_stage", stage),
        ("result", "fail" if problems else "pass"),
    ]
    print("pnr result: " + args.unit + " " + " ".join(f"{name} {value}" for name, value in fields))
    for problem in problems:
        print(f"pnr problem: {args.unit}: {problem}")
    return status


if __name__ == "__main__":
    sys.exit(main())
