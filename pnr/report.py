#!/usr/bin/env python3
"""Per-unit layout figures and pass or fail, from the flow's reports."""

import json
import re
import sys
from pathlib import Path

NUMBER = r"-?[0-9.]+(?:e[-+]?[0-9]+)?"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return {key: metrics[key] for key in keys}


def read_seconds(folder, first, last):
    try:
        return int(read_text(folder / last)) - int(read_text(folder / first))
    except ValueError as error:
        raise ReportError(f"{folder}: run time unreadable") from error


def parse_checks(path):
    slacks = {}
    nets = None
    hold = None
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        corner = re.fullmatch(rf"corner (\S+) setup ({NUMBER}) hold ({NUMBER})", line)
        routed = re.fullmatch(r"nets routed ([0-9]+) unrouted ([0-9]+)", line)
        holds = re.fullmatch(r"cells ([0-9]+) hold_buffers ([0-9]+)", line)
        if corner:
            slacks[corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
        elif routed:
            nets = (int(routed.group(1)), int(routed.group(2)))
        elif holds:
            hold = (int(holds.group(1)), int(holds.group(2)))
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    if set(slacks) != set(CORNERS) or nets is None or hold is None:
        raise ReportError(f"{path}: expected corners {' '.join(CORNERS)}, the net count and the hold buffers")
    return slacks, nets, hold


def unit_figures(folder):
    unit = folder.name
    logs = folder / "logs" / "asap7" / unit / "base"
    reports = folder / "reports" / "asap7" / unit / "base"
    route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    final = read_metrics(logs / "6_report.json", [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
    ])
    slacks, nets, hold = parse_checks(reports / "6_pnr_checks.rpt")
    equiv_code = read_text(folder / "equiv" / "exit_code").strip()
    figures = {
        "unit": unit,
        "cells": final["finish__design__instance__count__stdcell"],
        "macros": final["finish__design__instance__count__macros"],
        "area": final["finish__design__instance__area"],
        "utilization": final["finish__design__instance__utilization"],
        "drc": route["detailedroute__route__drc_errors"],
        "routed": nets[0],
        "unrouted": nets[1],
        "slacks": slacks,
        "hold_buffers": hold[1],
        "hold_share": hold[1] / hold[0] if hold[0] else 0.0,
        "equiv": equiv_code,
        "flow_s": read_seconds(folder, "start", "end"),
        "equiv_s": int(read_text(folder / "equiv" / "seconds")),
    }
    failures = []
    if figures["unrouted"] != 0:
        failures.append(f"{figures['unrouted']} nets unrouted")
    if figures["drc"] != 0:
        failures.append(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        setup, hold = slacks[corner]
        if setup < 0:
            failures.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            failures.append(f"hold slack {hold:.1f} ps at {corner}")
    if equiv_code != "0":
        failures.append(f"equivalence check exit {equiv_code}")
    return figures, failures


def main(folders):
    rows = []
    status = 0
    header = ("unit", "cells", "hold buffers", "macros", "area um2", "util", "WC setup", "WC hold",
              "BC setup", "BC hold", "DRC", "unrouted", "equiv", "flow s", "equiv s")
    for name in folders:
        folder = Path(name)
        try:
            figures, failures = unit_figures(folder)
        except ReportError as error:
            print(f"{folder.name}: FAIL, {error}")
            status = 1
            continue
        slacks = figures["slacks"]
        rows.append((figures["unit"], figures["cells"],
                     f"{figures['hold_buffers']} ({100 * figures['hold_share']:.1f}%)",
                     figures["macros"], f"{figures['area']:.0f}",
                     f"{100 * figures['utilization']:.1f}%",
                     f"{slacks['WC'][0]:.1f}", f"{slacks['WC'][1]:.1f}",
                     f"{slacks['BC'][0]:.1f}", f"{slacks['BC'][1]:.1f}",
                     figures["drc"], figures["unrouted"], figures["equiv"],
                     figures["flow_s"], figures["equiv_s"]))
        if failures:
            print(f"{folder.name}: FAIL, {', '.join(failures)}")
            status = 1
        else:
            print(f"{folder.name}: pass")
    if rows:
        widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
        for row in [header] + rows:
            print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)))
    return status


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: report.py UNIT_FOLDER...")
    sys.exit(main(sys.argv[1:]))
