"""Summary of random-mix soak runs: one line per run, failing unless every run passed."""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

from check_results import read_known, read_run

TOTALS = re.compile(r"random mix seed (\d+): (\d+) jobs, (\d+) nodes, (\d+) edges, (\d+) cycles, "
                    r"(\d+) problems(?:, (\d+) failing jobs, (\d+) aborts)?")
BATCH_END = re.compile(r"^batch (\d+): (\d+) cycles, counters")
PROBLEM = re.compile(r"^problem: (.*)")
POSTED = re.compile(r"^batch \d+ ring \d+ index \d+: job +\d+ (\S+) ")
EXTENSION = re.compile(r" ext sample=1 replace=(\d) K=(\d+)")


def sampling_tally(log):
    """Posted jobs with sampling on, less those whose descriptor fetch or check was made to
    fail: (aggregation jobs, SAMPLE jobs, with replacement, without, K = 1, K = 64, largest K)."""
    counts = [0, 0, 0, 0, 0, 0, 0]
    with open(log, errors="replace") as text:
        for line in text:
            match = POSTED.match(line)
            extension = EXTENSION.search(line) if match else None
            if not extension or " FAULT desc_" in line:
                continue
            fanout = int(extension.group(2))
            counts[1 if match.group(1).split("/")[1] == "sample" else 0] += 1
            counts[2 if extension.group(1) == "1" else 3] += 1
            counts[4] += fanout == 1
            counts[5] += fanout == 64
            counts[6] = max(counts[6], fanout)
    return counts


def read_soak_run(folder):
    """(build, simulator, seed, start seed, result, cycles, jobs, faults, seconds, first problem,
    sampling tally)"""
    folder = Path(folder)
    build, simulator, seed = folder.parts[-3:]
    start_file = folder / "simulator_seed"
    start = start_file.read_text().strip() if start_file.exists() else seed
    _, failed, _, problems, _ = read_run(folder, read_known())
    cycles = jobs = faults = last_cycles = "-"
    log = folder / "log"
    tally = sampling_tally(log) if log.exists() else [0] * 7
    if log.exists():
        with open(log, errors="replace") as text:
            for line in text:
                match = TOTALS.search(line)
                if match:
                    jobs, cycles = match.group(2), match.group(5)
                    if match.group(7) is not None:
                        faults = f"{match.group(7)}/{match.group(8)}"
                    continue
                match = BATCH_END.match(line)
                if match:
                    last_cycles = match.group(2)
                match = PROBLEM.match(line)
                if match:
                    problems.append(match.group(1))
    if failed and cycles == "-" and last_cycles != "-":
        cycles = f">{last_cycles}"
    results = folder / "results.xml"
    if failed and results.exists():
        try:
            for case in ET.parse(results).getroot().iter("testcase"):
                failure = case.find("failure")
                if failure is None:
                    failure = case.find("error")
                if failure is not None and failure.get("message"):
                    problems.insert(0, failure.get("message"))
        except ET.ParseError:
            pass
    if not failed and jobs == "-":
        failed, problems = 1, ["no totals line in the log"]
    seconds_file = folder / "seconds"
    seconds = seconds_file.read_text().strip() if seconds_file.exists() else "-"
    result = "FAIL" if failed else "PASS"
    return (build, simulator, seed, start, result, cycles, jobs, faults, seconds,
            problems[0] if problems else "", tally)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", action="store_true", help="print one run and never fail")
    parser.add_argument("--summary", help="file for the table")
    parser.add_argument("--jobs", default="-", help="runs side by side")
    parser.add_argument("folders", nargs="*")
    args = parser.parse_args()

    rows = [read_soak_run(folder) for folder in args.folders]
    if args.run:
        for row in rows:
            print(f"{row[4]} soak {row[0]} {row[1]} seed {row[2]}: {row[5]} cycles, {row[6]} jobs, "
                  f"{row[8]} s{', ' + row[9][:200] if row[9] else ''}")
        return 0

    header = ("build", "simulator", "seed", "start seed", "result", "cycles", "jobs", "failed/aborts",
              "seconds", "sampled/SAMPLE")
    lines = ["  ".join(f"{h:>13}" for h in header) + "  first problem"]
    for row in rows:
        lines.append("  ".join(f"{v:>13}" for v in row[:9] + (f"{row[10][0]}/{row[10][1]}",))
                     + f"  {row[9][:300]}")
    failing = [row for row in rows if row[4] != "PASS"]
    total = sum(int(row[8]) for row in rows if row[8].isdigit())
    builds = sorted({row[0] for row in rows})
    per_build = ", ".join(f"{b} {sum(1 for r in rows if r[0] == b)}" for b in builds)
    lines.append(f"{len(rows)} runs ({per_build}), {len(failing)} failed, {total} run-seconds, "
                 f"{args.jobs} side by side")
    finished = [row for row in rows if row[5].isdigit()]
    tally = [sum(row[10][i] for row in rows) for i in range(6)] + [max((row[10][6] for row in rows), default=0)]
    lines.append(f"{sum(int(row[6]) for row in finished)} jobs and "
                 f"{sum(int(row[5]) for row in finished)} cycles in the {len(finished)} runs that "
                 f"finished. Jobs with sampling on, less failed descriptors: {tally[0]} aggregation and {tally[1]} "
                 f"SAMPLE, {tally[2]} with replacement and {tally[3]} without, K = 1 in "
                 f"{tally[4]}, K = 64 in {tally[5]}, largest K {tally[6]}")
    if not rows:
        lines.append("no runs")
    text = "\n".join(lines) + "\n"
    if args.summary:
        Path(args.summary).parent.mkdir(parents=True, exist_ok=True)
        Path(args.summary).write_text(text)
    print(text, end="")
    return 1 if failing or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
