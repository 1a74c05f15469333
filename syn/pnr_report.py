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


def routed_nets(route_log, route_metrics, path):
    # The route step stops on an unrouted net, so a finished log means all
    text = read_text(route_log)
    finished = re.search(r"^write_db \S+/5_2_route\.odb$", text, re.M)
    if "Design has unrouted nets" in text or not finished:
        raise ReportError(f"{route_log}: the route did not finish")
    return metric(route_metrics, path, "detailedroute__route__net")


def drc_count(path):
    # Three lines a violation: type, sources, box
    count = 0
    for line in read_text(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif not re.match(r"\t(srcs: |bbox = )", line):
            raise ReportError(f"{path}: unparsed line: {line}")
    return count


def corner_slacks(path):
    # "corner WC max", then a table of the worst slack of each path group
    slacks = {}
    corner = None
    for line in read_text(path).splitlines():
        heading = re.fullmatch(r"corner (\w+) (max|min)", line)
        group = re.fullmatch(r"\S+\s+(-?[0-9.]+)", line)
        if heading:
            corner = heading.groups()
        elif corner and group:
            value = float(group.group(1))
            slacks[corner] = min(value, slacks.get(corner, value))
        elif corner and (re.fullmatch(r"Group\s+Slack|-+", line) or not line.strip()):
            continue
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    if not slacks:
        raise ReportError(f"{path}: no slack")
    return slacks


def main():
    if len(sys.argv) != 3:
        raise ReportError("usage: pnr_report.py WORK_HOME DESIGN_NICKNAME")
    work, design = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"

    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    nets = routed_nets(logs / "5_2_route.log", route, route_path)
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

    print(f"pnr: every net routed ({nets} nets), DRC violations {drc_route}")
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
