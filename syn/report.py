#!/usr/bin/env python3
"""Summarize one synthesis run from the reports in its output folder."""

import argparse
import re
import sys
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")
FLOP_PREFIXES = ("DFF", "ASYNC_DFF", "SDF")
LATCH_PREFIXES = ("DHL", "DLL")
NUMBER = r"-?[0-9.]+(?:e[-+]?[0-9]+)?"


class ReportError(Exception):
    pass


def read_lines(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{name}: missing")
    lines = path.read_text().splitlines()
    lines = [line for line in lines if not line.startswith("# generated-by:")]
    if not any(line.strip() for line in lines):
        raise ReportError(f"{name}: empty")
    return lines


def unit_of(module):
    return re.sub(r"(__[0-9a-f]+)?(\$[0-9]+)?$", "", module)


def parse_clock(folder):
    lines = read_lines(folder, "clock.rpt")
    match = re.fullmatch(rf"clock (\S+) period ({NUMBER})", lines[0].strip())
    if not match or len([line for line in lines if line.strip()]) != 1:
        raise ReportError("clock.rpt: expected one line 'clock NAME period T'")
    return match.group(1), float(match.group(2))


def parse_results(folder):
    keys = {
        "cells": "cells",
        "registers": "registers",
        "area": "area",
        "worst slack": "wns",
        "total negative slack": "tns",
    }
    ignored = ("slacks are by", "cpu ", "peak memory ")
    found = {}
    for line in read_lines(folder, "results.rpt"):
        text = line.strip()
        if not text or text.startswith(ignored):
            continue
        match = re.fullmatch(rf"([a-z ]+?) ({NUMBER}|none)", text)
        if not match or match.group(1) not in keys:
            raise ReportError(f"results.rpt: unparsed line: {text}")
        if match.group(2) == "none":
            raise ReportError(f"results.rpt: {match.group(1)} is not timed")
        found[keys[match.group(1)]] = float(match.group(2))
    missing = [key for key in keys.values() if key not in found]
    if missing:
        raise ReportError(f"results.rpt: missing {', '.join(missing)}")
    return found


def parse_estimate(folder):
    # the tool's own slack after buffering and clock tree, from its closing note
    for line in read_lines(folder, "log.txt"):
        if "[FLOW-040]" not in line:
            continue
        match = re.search(rf"the clock of ({NUMBER}) ps is (missed|met)[a-z ]*? ({NUMBER}) ps",
                          line)
        if match:
            slack = float(match.group(3))
            return -slack if match.group(2) == "missed" else slack
        raise ReportError(f"log.txt: unparsed estimate: {line.strip()}")
    raise ReportError("log.txt: no estimate of the layout")


def parse_paths(folder):
    paths = []
    current = None
    state = "between"
    for line in read_lines(folder, "worst_paths.rpt"):
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(rf"Endpoint (\S+), slack ({NUMBER})", text)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "levels": 0}
            paths.append(current)
            state = "start"
            continue
        if current is None:
            raise ReportError(f"worst_paths.rpt: line before any path: {text}")
        if state == "start":
            match = re.fullmatch(r"Startpoint (\S+), rising edge of (\S+)", text)
            if not match:
                match = re.fullmatch(r"Startpoint (\S+)", text)
            if not match:
                raise ReportError(f"worst_paths.rpt: unparsed start: {text}")
            current["start"] = match.group(1)
            state = "header"
        elif state == "header":
            if not text.startswith("delay"):
                raise ReportError(f"worst_paths.rpt: unparsed header: {text}")
            state = "rows"
        elif state == "rows":
            if re.match(rf"{NUMBER}\s+{NUMBER}\s+[v^]\s", text):
                current["levels"] += 1
            elif re.match(rf"{NUMBER}\s+arrival at ", text):
                state = "required"
            else:
                raise ReportError(f"worst_paths.rpt: unparsed path line: {text}")
        elif state == "required":
            if not re.fullmatch(rf"{NUMBER}\s+required", text):
                raise ReportError(f"worst_paths.rpt: unparsed line: {text}")
            state = "slack"
        elif state == "slack":
            if not re.fullmatch(rf"{NUMBER}\s+slack \((violated|met|MET|VIOLATED)\)", text):
                raise ReportError(f"worst_paths.rpt: unparsed line: {text}")
            state = "between"
        else:
            raise ReportError(f"worst_paths.rpt: unparsed line: {text}")
    if not paths or state != "between":
        raise ReportError("worst_paths.rpt: no complete path")
    # a register pin starts the first cell row, so it is not a level of logic
    for path in paths:
        path["levels"] = max(path["levels"] - 1, 0)
    return paths


def parse_violations(folder, wns):
    path = folder / "violations.rpt"
    if not path.is_file():
        raise ReportError("violations.rpt: missing")
    units = {}
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text or text.startswith("# generated-by:"):
            continue
        # the timer's line when no endpoint fails
        if text == "no path is found" and wns >= 0:
            continue
        match = re.fullmatch(rf"Endpoint (\S+), slack ({NUMBER}), from (\S+)", text)
        if not match:
            raise ReportError(f"violations.rpt: unparsed line: {text}")
        end = match.group(1)
        unit = end.split("/")[0] if "/" in end else "abx_top"
        entry = units.setdefault(unit, [0, 0.0, 0.0])
        slack = float(match.group(2))
        entry[0] += 1
        entry[1] = min(entry[1], slack)
        entry[2] += slack
    if wns < 0 and not units:
        raise ReportError("violations.rpt: no failing endpoint, but the worst slack is negative")
    return units


def parse_cells(folder):
    modules = {}
    instances = {}
    module = None
    for line in read_lines(folder, "cells.rpt"):
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"=== (.+) ===", text)
        if match:
            module = {"area": 0.0, "cell_count": 0, "cells": {}, "submodules": {}}
            modules[match.group(1)] = module
            continue
        if module is None:
            raise ReportError(f"cells.rpt: line before any module: {text}")
        if re.fullmatch(r"\d+\s+-\s+(ports|port bits|submodules)", text):
            continue
        match = re.fullmatch(rf"(\d+)\s+({NUMBER})\s+cells", text)
        if match:
            module["cell_count"] = int(match.group(1))
            module["area"] = float(match.group(2))
            continue
        match = re.fullmatch(rf"(\d+)\s+({NUMBER})\s+(\S+)", text)
        if match:
            module["cells"][match.group(3)] = (int(match.group(1)), float(match.group(2)))
            continue
        match = re.fullmatch(r"(\d+)\s+-\s+(\S+)", text)
        if match:
            module["submodules"][match.group(2)] = int(match.group(1))
            continue
        if text.startswith(("Chip area for ", "of which used for sequential")):
            continue
        raise ReportError(f"cells.rpt: unparsed line: {text}")
    if "design hierarchy" not in modules:
        raise ReportError("cells.rpt: no design hierarchy section")
    for name, module in modules.items():
        for child, count in module["submodules"].items():
            instances[child] = instances.get(child, 0) + count
    return modules, instances


def summarize_module(module):
    macro_area = 0.0
    flops = 0
    latches = 0
    for cell, (count, area) in module["cells"].items():
        if cell.startswith(MACRO_PREFIXES):
            macro_area += area
        elif cell.startswith(FLOP_PREFIXES):
            flops += count
        elif cell.startswith(LATCH_PREFIXES):
            latches += count
    return module["area"] - macro_area, flops, latches


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path)
    args = parser.parse_args()
    folder = args.folder

    try:
        clock, period = parse_clock(folder)
        results = parse_results(folder)
        estimate = parse_estimate(folder)
        paths = parse_paths(folder)
        violations = parse_violations(folder, results["wns"])
        modules, instances = parse_cells(folder)
    except ReportError as error:
        print(f"synthesis report: {error}", file=sys.stderr)
        return 1

    whole = modules["design hierarchy"]
    top_area, top_flops, top_latches = summarize_module(whole)
    macros = {cell: count for cell, (count, _) in whole["cells"].items()
              if cell.startswith(MACRO_PREFIXES)}

    out = []
    out.append(f"Synthesis of {folder.name}, slow corner, clock {clock} at {period:.0f} ps")
    out.append("")
    out.append(f"{'worst slack, layout estimate':34}{estimate:12.1f} ps")
    out.append(f"{'worst slack, ideal clocks':34}{results['wns']:12.1f} ps")
    out.append(f"{'total negative slack':34}{results['tns']:12.1f} ps")
    reached = period - min(estimate, 0.0)
    out.append(f"{'period reached, layout estimate':34}{reached:12.1f} ps "
               f"({1e6 / reached:.0f} MHz)")
    out.append(f"{'cells':34}{int(results['cells']):12d}")
    out.append(f"{'flops':34}{top_flops:12d}")
    out.append(f"{'latches':34}{top_latches:12d}")
    out.append(f"{'standard-cell area':34}{top_area:12.1f} um2")
    out.append(f"{'total area with macros':34}{whole['area']:12.1f} um2")
    out.append("")

    out.append(f"Worst {len(paths)} paths")
    out.append(f"{'slack ps':>10} {'levels':>6}  start -> end")
    for path in paths:
        out.append(f"{path['slack']:10.1f} {path['levels']:6d}  {path['start']} -> {path['end']}")
    out.append("")

    out.append("Failing endpoints per instance")
    if not violations:
        out.append("none")
    else:
        out.append(f"{'instance':40}{'endpoints':>10}{'worst ps':>10}{'total ps':>12}")
        for unit, (count, worst, total) in sorted(violations.items(), key=lambda item: item[1][1]):
            out.append(f"{unit:40}{count:10d}{worst:10.1f}{total:12.1f}")
    out.append("")

    units = {}
    for name, module in modules.items():
        if name in ("design hierarchy",):
            continue
        count = instances.get(name, 1)
        area, flops, latches = summarize_module(module)
        unit = unit_of(name)
        entry = units.setdefault(unit, [0, 0.0, 0, 0])
        entry[0] += count
        entry[1] += area * count
        entry[2] += flops * count
        entry[3] += latches * count
    out.append("Standard cells per unit (abx_top is the logic of the top itself)")
    out.append(f"{'unit':26}{'copies':>7}{'area um2':>12}{'flops':>10}")
    for unit, (count, area, flops, _) in sorted(units.items(), key=lambda item: -item[1][1]):
        out.append(f"{unit:26}{count:7d}{area:12.1f}{flops:10d}")
    out.append("")

    if not macros:
        out.append("Macros: none")
    else:
        out.append("Macros")
        out.append(f"{'macro':26}{'count':>7}")
        for cell, count in sorted(macros.items()):
            out.append(f"{cell:26}{count:7d}")
        out.append(f"{'total':26}{sum(macros.values()):7d}")
    out.append("")

    met = estimate >= 0.0 and results["wns"] >= 0.0
    out.append("timing met" if met else "timing not met")
    print("\n".join(out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
