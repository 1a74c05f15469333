#!/usr/bin/env python3
"""Summary of a finished layout: routed nets, DRC count, slack at each corner, area."""

import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def routed_nets(log_path):
    # Global route counts the nets it routes; detailed route must end cleanly
    text = read_text(log_path)
    counts = re.findall(r"^\[INFO GRT-0014\] Routed nets: (\d+)$", text, re.M)
    if not counts:
        raise ReportError(f"{log_path}: no count of routed nets")
    return int(counts[-1])


def drc_count(path):
    # One violation per "violation type" entry of the router's DRC report
    text = read_text(path)
    count = 0
    for line in text.splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif not line.strip() or line.startswith(("  ", "\t", "srcs:", "bbox", "layer")):
            continue
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    return count


def corner_slacks(path):
    # Pairs of lines: "corner WC max" and "worst slack -12.3"
    slacks = {}
    corner = None
    for line in read_text(path).splitlines():
        heading = re.fullmatch(r"corner (\w+) (max|min)", line)
        value = re.fullmatch(r"worst slack (-?[0-9.]+(?:e[-+]?\d+)?)", line)
        if heading and corner is None:
            corner = heading.groups()
        elif value and corner is not None:
            slacks[corner] = float(value.group(1))
            corner = None
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    if corner is not None or not slacks:
        raise ReportError(f"{path}: incomplete")
    return slacks


def main():
    if len(sys.argv) != 3:
        raise ReportError("usage: pnr_report.py WORK_HOME DESIGN_NICKNAME")
    work, design = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"

    nets = routed_nets(logs / "5_1_grt.log")
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    drc_route = metric(route, route_path, "detailedroute__route__drc_errors")
    drc_file = drc_count(reports / "5_route_drc.rpt")
    if drc_file != drc_route:
        raise ReportError(f"DRC counts differ: {drc_file} in the report, {drc_route} in the metrics")

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    area = metric(finish, finish_path, "finish__design__instance__area")
    macros = metric(finish, finish_path, "finish__design__instance__area__macros")
    utilization = metric(finish, finish_path, "finish__design__instance__utilization")
    cells = metric(finish, finish_path, "finish__design__instance__count__stdcell")
    core = metric(finish, finish_path, "finish__design__core__area")

    slacks = corner_slacks(reports / "6_finish_corners.rpt")

    print(f"pnr: routed nets {nets}, DRC violations {drc_route}")
    for corner in sorted({c for c, _ in slacks}, reverse=True):
        setup = slacks.get((corner, "max"))
        hold = slacks.get((corner, "min"))
        if setup is None or hold is None:
            raise ReportError(f"corner {corner} lacks setup or hold slack")
        print(f"pnr: corner {corner}: worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
    print(f"pnr: {cells} standard cells, cell area {area:.0f} um2 ({macros:.0f} um2 of macros), "
          f"core {core:.0f} um2, utilization {100 * utilization:.1f} %")

    met = drc_route == 0 and all(value >= 0 for value in slacks.values())
    print("pnr: " + ("every target met" if met else "targets missed"))
    return 0 if met else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"pnr: {error}", file=sys.stderr)
        sys.exit(2)
