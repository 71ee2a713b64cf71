#!/usr/bin/env python3
"""Compare the cells of the units synthesized alone with the top's synthesis."""

import argparse
import importlib.util
import sys
from pathlib import Path

SYN_REPORT = Path(__file__).resolve().parent.parent / "syn" / "report.py"


def load_syn_report():
    spec = importlib.util.spec_from_file_location("syn_report", SYN_REPORT)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def parse_unit(text):
    try:
        name, folder, module, copies = text.split(":")
        return name, Path(folder), module, int(copies)
    except ValueError as error:
        raise argparse.ArgumentTypeError(f"expected UNIT:FOLDER:MODULE:COPIES, got '{text}'") from error


def own_cells(module):
    return sum(count for count, _ in module["cells"].values())


def enclosing(name, kept):
    # a unit's module lies inside the kept module whose name is its longest prefix
    matches = [module for module in kept if name == module or name.startswith(module + "_")]
    return max(matches, key=len) if matches else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", type=Path, required=True, help="synthesis folder of the top")
    parser.add_argument("--tolerance", type=float, required=True,
                        help="largest difference of the totals, in percent of the top")
    parser.add_argument("units", nargs="+", type=parse_unit, metavar="UNIT:FOLDER:MODULE:COPIES")
    args = parser.parse_args()
    report = load_syn_report()
    status = 0

    units = []
    for name, folder, module, copies in args.units:
        try:
            cells = int(report.parse_results(folder)["cells"])
        except report.ReportError as error:
            print(f"{name}: FAIL, {folder}: {error}")
            status = 1
            continue
        units.append((name, module, copies, cells))

    try:
        top_cells = int(report.parse_results(args.top)["cells"])
        modules, instances = report.parse_cells(args.top)
    except report.ReportError as error:
        print(f"top: FAIL, {args.top}: {error}")
        return 1

    print(f"{'unit':20}{'module':26}{'copies':>7}{'cells':>10}{'total':>10}")
    for name, module, copies, cells in units:
        print(f"{name:20}{module:26}{copies:7d}{cells:10d}{copies * cells:10d}")
    unit_total = sum(copies * cells for _, _, copies, cells in units)
    print()

    # the top's kept modules, each counted over all its copies
    kept = {}
    for name, module in modules.items():
        if name == "design hierarchy":
            continue
        base = report.unit_of(name)
        kept[base] = kept.get(base, 0) + own_cells(module) * instances.get(name, 1)
    groups = {}
    for name, module, copies, cells in units:
        group = enclosing(module, kept) or "(not kept in the top)"
        entry = groups.setdefault(group, [[], 0])
        entry[0].append(name)
        entry[1] += copies * cells

    print(f"{'top module':26}{'top cells':>10}{'unit cells':>11}{'difference':>11}  units")
    for group in sorted(set(kept) | set(groups)):
        names, cells = groups.get(group, [[], 0])
        top = kept.get(group)
        top_text = f"{top:10d}" if top is not None else f"{'-':>10}"
        difference = f"{cells - top:+11d}" if top is not None else f"{'-':>11}"
        print(f"{group:26}{top_text}{cells:11d}{difference}  {' '.join(names) or '-'}")
    print()

    difference = unit_total - top_cells
    share = 100 * difference / top_cells if top_cells else float("inf")
    print(f"{'units, every copy':34}{unit_total:10d}")
    print(f"{'top, ' + str(args.top):34}{top_cells:10d}")
    print(f"{'difference':34}{difference:+10d} ({share:+.1f}%)")
    if len(units) != len(args.units):
        print("FAIL, some units have no synthesis report")
    elif abs(share) > args.tolerance:
        print(f"FAIL, the totals differ by more than {args.tolerance:g}%")
        status = 1
    else:
        print(f"pass, the totals differ by {args.tolerance:g}% or less")
    return status


if __name__ == "__main__":
    sys.exit(main())
