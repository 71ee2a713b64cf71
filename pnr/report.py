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
    """Figures of one unit and the reasons it fails. A figure whose report is
    missing is left out and its absence fails the unit."""
    unit = folder.name
    logs = folder / "logs" / "asap7" / unit / "base"
    reports = folder / "reports" / "asap7" / unit / "base"
    figures = {"unit": unit}
    failures = []
    if not folder.is_dir():
        return figures, [f"{folder}: not run"]

    try:
        route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        figures["drc"] = route["detailedroute__route__drc_errors"]
    except ReportError as error:
        failures.append(str(error))

    try:
        final = read_metrics(logs / "6_report.json", [
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__instance__utilization",
        ])
        figures["macros"] = final["finish__design__instance__count__macros"]
        figures["area"] = final["finish__design__instance__area"]
        figures["utilization"] = final["finish__design__instance__utilization"]
    except ReportError as error:
        failures.append(str(error))

    try:
        slacks, nets, hold = parse_checks(reports / "6_pnr_checks.rpt")
        figures["slacks"] = slacks
        figures["routed"], figures["unrouted"] = nets
        figures["cells"], figures["hold_buffers"] = hold
        figures["hold_share"] = hold[1] / hold[0] if hold[0] else 0.0
    except ReportError as error:
        failures.append(str(error))

    try:
        figures["flow_s"] = read_seconds(folder, "start", "end")
    except ReportError as error:
        failures.append(str(error))

    try:
        figures["equiv"] = read_text(folder / "equiv" / "exit_code").strip()
        figures["equiv_s"] = int(read_text(folder / "equiv" / "seconds"))
    except ReportError as error:
        failures.append(str(error))
    except ValueError as error:
        failures.append(f"{folder / 'equiv' / 'seconds'}: {error}")

    if figures.get("unrouted", 0) != 0:
        failures.append(f"{figures['unrouted']} nets unrouted")
    if figures.get("drc", 0) != 0:
        failures.append(f"{figures['drc']} DRC violations")
    for corner, (setup, hold) in figures.get("slacks", {}).items():
        if setup < 0:
            failures.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            failures.append(f"hold slack {hold:.1f} ps at {corner}")
    if "equiv" in figures and figures["equiv"] != "0":
        failures.append(f"equivalence check exit {figures['equiv']}")
    return figures, failures


def cell(figures, key, form="{}"):
    return form.format(figures[key]) if key in figures else "-"


def table_row(figures, failures):
    slacks = figures.get("slacks", {})
    corner = [f"{slacks[name][index]:.1f}" if name in slacks else "-"
              for name in CORNERS for index in (0, 1)]
    hold = "-"
    if "hold_buffers" in figures:
        hold = f"{figures['hold_buffers']} ({100 * figures['hold_share']:.1f}%)"
    utilization = "-"
    if "utilization" in figures:
        utilization = f"{100 * figures['utilization']:.1f}%"
    return (figures["unit"], "FAIL" if failures else "pass", cell(figures, "cells"), hold,
            cell(figures, "macros"), cell(figures, "area", "{:.0f}"), utilization, *corner,
            cell(figures, "drc"), cell(figures, "unrouted"), cell(figures, "equiv"),
            cell(figures, "flow_s"), cell(figures, "equiv_s"))


def main(folders):
    header = ("unit", "result", "cells", "hold buffers", "macros", "area um2", "util",
              "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "unrouted", "equiv",
              "flow s", "equiv s")
    rows = []
    status = 0
    for name in folders:
        figures, failures = unit_figures(Path(name))
        rows.append(table_row(figures, failures))
        if failures:
            print(f"{figures['unit']}: FAIL, {', '.join(failures)}")
            status = 1
        else:
            print(f"{figures['unit']}: pass")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)))
    return status


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: report.py UNIT_FOLDER...")
    sys.exit(main(sys.argv[1:]))
