"""Table of the unit layouts: cells, area, utilization, slack per corner, routed nets, DRC.

Exits 2 when a report is missing or a figure cannot be read, 1 when a layout misses sign-off
(an unrouted net, a router DRC violation, a marker of the design rule check or a negative
slack), 0 otherwise.
"""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is {value!r}")
    return value


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    nets = None
    markers = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        match_slack = re.fullmatch(r"slack (\w+) (setup|hold) (-?\d+(?:\.\d+)?)", line.strip())
        match_nets = re.fullmatch(r"nets (\d+) routed (\d+)", line.strip())
        match_markers = re.fullmatch(r"check_drc markers (\d+)", line.strip())
        if match_slack:
            slack[(match_slack[1], match_slack[2])] = float(match_slack[3])
        elif match_nets:
            nets = (int(match_nets[1]), int(match_nets[2]))
        elif match_markers:
            markers = int(match_markers[1])
        else:
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    if markers is None:
        raise ReportError(f"{path}: no marker count of the design rule check")
    return slack, nets, markers


def drc_entries(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def unit_row(folder, unit):
    base = folder / unit
    logs = base / "logs" / PLATFORM / unit / "base"
    reports = base / "reports" / PLATFORM / unit / "base"
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path) + metric(
        finish, "finish__design__instance__count__macros", finish_path
    )
    area = metric(finish, "finish__design__instance__area", finish_path)
    utilization = metric(finish, "finish__design__instance__utilization", finish_path)
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    listed = drc_entries(reports / "5_route_drc.rpt")
    if listed != drc:
        raise ReportError(f"{unit}: router counted {drc} DRC violations, its report lists {listed}")
    slack, (nets, routed), markers = read_signoff(reports / "6_signoff.rpt")
    listed_markers = drc_entries(reports / "6_check_drc.rpt")
    if listed_markers != markers:
        raise ReportError(
            f"{unit}: sign-off counted {markers} check_drc markers, its report lists "
            f"{listed_markers}"
        )
    met = routed == nets and drc == 0 and markers == 0 and min(slack.values()) >= 0
    row = [unit, f"{int(cells)}", f"{area:.1f}", f"{100 * utilization:.1f}"]
    row += [f"{slack[(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS]
    row += [f"{routed}/{nets}", f"{int(drc)}", f"{markers}", "met" if met else "missed"]
    return row, met


def main(argv):
    if len(argv) < 3:
        print("usage: pnr_table.py LAYOUT_FOLDER UNIT...", file=sys.stderr)
        return 2
    folder = Path(argv[1])
    header = ["unit", "cells", "area um2", "util %"]
    header += [f"{check} {corner} ps" for corner in CORNERS for check in CHECKS]
    header += ["routed nets", "DRC", "check_drc", "sign-off"]
    rows = []
    errors = []
    all_met = True
    for unit in argv[2:]:
        try:
            row, met = unit_row(folder, unit)
        except ReportError as error:
            errors.append(str(error))
            row, met = [unit] + ["-"] * (len(header) - 2) + ["no report"], False
        rows.append(row)
        all_met = all_met and met
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        return 2
    return 0 if all_met else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
