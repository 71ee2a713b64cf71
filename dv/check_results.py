"""Reads the results of cocotb runs and CI steps and fails on anything but a clean pass.

A run passes only if its simulator exited 0, its log holds no HDL error line and
its results file lists at least one test and no failure. A missing results file, a crash, a time-out or a
failed build counts as one failure of the run. A run folder holding a file
expected_error names the assertions that the run must fire: it passes only if
each of them is logged and no other, and the simulator may then exit 1.
A CI step passes only if its command exited 0.

A test named in known_failures.txt is reported apart only while it fails with
its listed message, a part of the failure text of its results file (of the
step's log for a CI step). Any other failure of it counts as a failure.
"""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

EXIT_MEANING = {"124": "timed out", "build": "build failed"}

# tests that fail for a reason listed in doc/known_issues.rst: reported, never passed,
# and kept out of the failure count; a crash or HDL error of their run still fails.
# a CI step is named as run "ci" and test STEP.
KNOWN_FILE = Path(__file__).resolve().parent / "known_failures.txt"


class KnownFileError(Exception):
    pass


# the reason opens with the expected message in double quotes, in which \" and \\
# stand for a quote and a backslash
KNOWN_LINE = re.compile(r'(\S+)\s+(\S+)\s+"((?:[^"\\]|\\.)+)"\s+(\S.*)')


def read_known(path=KNOWN_FILE):
    """{(run, test): (message, reason)} of the known failures file"""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = KNOWN_LINE.fullmatch(line.strip())
        if not match:
            raise KnownFileError(f'{path.name}:{number}: expected run test "message" reason: {line[:120]}')
        run, test, message, reason = match.groups()
        known[(run, test)] = (re.sub(r"\\(.)", r"\1", message), reason)
    return known


def failure_text(element):
    """type, message and traceback of a failure or error element of a results file"""
    return "\n".join(part for part in (element.get("type"), element.get("message"), element.text) if part)


def entry_of(run_name):
    """the entry of dv/tests*.mk that a run belongs to, which a split run names in NAME_partK"""
    return re.sub(r"_part\d+$", "", run_name)


def read_run(folder, known=None):
    """Return (passed, failed, skipped, problems, known failures) of one run folder."""
    folder = Path(folder)
    known = known or {}
    run_name = folder.parts[-2] if len(folder.parts) > 1 else folder.name
    problems = []
    expected = []
    passed = failed = skipped = 0

    expect_file = folder / "expected_error"
    expect = expect_file.read_text().split() if expect_file.exists() else []

    exit_file = folder / "exit_code"
    code = exit_file.read_text().strip() if exit_file.exists() else "missing"
    if code != "0" and not (expect and code == "1"):
        problems.append(f"simulator exit {code} ({EXIT_MEANING.get(code, 'crash or HDL error')})")

    # an assertion that fails under cocotb does not always change the exit code
    log = folder / "log"
    fired = set()
    if log.exists():
        with open(log, errors="replace") as text:
            for line in text:
                if line.startswith("ERROR: ") or "%Error" in line:
                    name = next((n for n in expect if line.rstrip().endswith(f".{n}: {n}")), None)
                    if name:
                        fired.add(name)
                        continue
                    problems.append(f"HDL error in log: {line.strip()[:160]}")
                    break
    for name in expect:
        if name not in fired:
            problems.append(f"expected assertion {name} did not fire")

    results = folder / "results.xml"
    if not results.exists():
        problems.append("no results file")
    else:
        try:
            root = ET.parse(results).getroot()
        except ET.ParseError as error:
            problems.append(f"unreadable results file: {error}")
            root = None
        cases = [] if root is None else list(root.iter("testcase"))
        if root is not None and not cases:
            problems.append("no test ran")
        for case in cases:
            name = case.get("name")
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            if problem is not None:
                listed = known.get((run_name, name)) or known.get((entry_of(run_name), name))
                if listed and listed[0] in failure_text(problem):
                    expected.append(f"{name}: {listed[1]}")
                    continue
                failed += 1
                if listed:
                    problems.append(f"test {name} failed, but not with its known message {listed[0]!r}")
                else:
                    problems.append(f"test {name} failed")
            elif case.find("skipped") is not None:
                skipped += 1
            else:
                passed += 1

    if problems and failed == 0:
        failed = 1
    return passed, failed, skipped, problems, expected


def seconds_of(folder):
    path = Path(folder) / "seconds"
    return f" in {path.read_text().strip()} s" if path.exists() else ""


# a line of the shell's times: user and system time, as in 1m2.50s 0m0.31s
TIMES_LINE = re.compile(r"(\d+)m([\d.]+)s\s+(\d+)m([\d.]+)s")


def cpu_of(path):
    """CPU seconds that the shell's times wrote to a file, its own and its children's; None where missing"""
    path = Path(path)
    if not path.exists():
        return None
    total = 0.0
    for line in path.read_text().splitlines():
        match = TIMES_LINE.fullmatch(line.strip())
        if not match:
            return None
        minutes_user, user, minutes_system, system = match.groups()
        total += 60 * (int(minutes_user) + int(minutes_system)) + float(user) + float(system)
    return total


def read_step(folder):
    """(exit code, seconds, finish time) of one CI step folder; None where missing"""
    values = []
    for name in ("exit_code", "seconds", "finished"):
        path = Path(folder) / name
        text = path.read_text().strip() if path.exists() else ""
        values.append(int(text) if text.lstrip("-").isdigit() else None)
    return values


def step_known(folder, known):
    """the reason of a failed CI step listed as known, if its log holds the listed message"""
    listed = known.get(("ci", Path(folder).name))
    log = Path(folder) / "log"
    if listed and log.exists() and listed[0] in log.read_text(errors="replace"):
        return listed[1]
    return None


def report_step(folder):
    code, seconds, _ = read_step(folder)
    name = Path(folder).name
    if code == 0:
        print(f"PASS step {name} in {seconds} s")
        return
    print(f"FAIL step {name}: exit {code} after {seconds} s, see {folder}/log")
    log = Path(folder) / "log"
    if log.exists():
        for line in log.read_text(errors="replace").splitlines()[-15:]:
            print(f"  {line}")


def longest_jobs(runs, count=12):
    """the longest test runs and Verilator builds, by their recorded seconds"""
    jobs = []
    builds = set()
    for folder in runs:
        path = Path(folder) / "seconds"
        if path.exists():
            jobs.append((int(path.read_text()), "/".join(Path(folder).parts[-2:])))
    for path in Path("build/verilator").glob("*/seconds"):
        builds.add((int(path.read_text()), f"verilator build {path.parent.name}"))
    return sorted(jobs + sorted(builds), reverse=True)[:count]


def report_ci(steps, runs, start, known):
    """one line per step, the longest jobs, and the count of every test and step"""
    total_passed = total_failed = total_skipped = 0
    notes = []
    run_cpu = {}
    for run in runs:
        run_cpu.setdefault(Path(run).name, []).append(cpu_of(Path(run) / "cpu"))
    build_cpu = [cpu_of(path.parent / "cpu") for path in Path("build/verilator").glob("*/seconds")]
    print(f"{'step':18} {'result':7} {'seconds':>8} {'done at':>8} {'cpu s':>8}")
    for folder in steps:
        name = Path(folder).name
        code, seconds, finished = read_step(folder)
        cpu = cpu_of(Path(folder) / "cpu")
        if name == "test":
            # the runs overlap other steps, so the test step shows their summed time and the last one's end
            times = [Path(run) / "seconds" for run in runs if (Path(run) / "seconds").exists()]
            builds = list(Path("build/verilator").glob("*/seconds"))
            seconds = sum(int(path.read_text()) for path in times + builds)
            finished = max([int(path.stat().st_mtime) for path in times] + [finished or 0])
            cpu = cpu_sum([value for values in run_cpu.values() for value in values] + build_cpu)
        done = f"{finished - start}" if finished is not None and start else "?"
        if code is None:
            verdict = "MISSING"
        elif code == 0:
            verdict = "PASS"
        else:
            verdict = "KNOWN" if step_known(folder, known) else "FAIL"
        print(f"{name:18} {verdict:7} {seconds if seconds is not None else '?':>8} {done:>8} "
              f"{format_cpu(cpu):>8}")
        if name == "test":
            # the test step is counted by its tests
            for run in runs:
                passed, failed, skipped, _, expected = read_run(run, known)
                total_passed += passed
                total_failed += failed
                total_skipped += skipped
                notes += [f"{'/'.join(Path(run).parts[-2:])} {item}" for item in expected]
            if code is None:
                total_failed += 1
        elif code == 0:
            total_passed += 1
        elif step_known(folder, known):
            notes.append(f"step {name}: {step_known(folder, known)}")
        else:
            total_failed += 1
    print("longest jobs:")
    for seconds, name in longest_jobs(runs):
        print(f"  {seconds:6} s  {name}")
    # the mutants step's CPU time holds the unmutated runs that it makes for the test step
    parts = [f"{format_cpu(cpu_sum(values))} s in {len(values)} {kind} runs" for kind, values in sorted(run_cpu.items())]
    parts.append(f"{format_cpu(cpu_sum(build_cpu))} s in {len(build_cpu)} Verilator builds")
    total = cpu_of(Path(steps[0]).parent / "cpu") if steps else None
    print(f"cpu time: {format_cpu(total)} s in all; {', '.join(parts)}")
    return total_passed, total_failed, total_skipped, notes


def cpu_sum(values):
    """the sum of CPU times, None if any is missing"""
    return None if any(value is None for value in values) else sum(values)


def format_cpu(value):
    return "?" if value is None else f"{value:.0f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", action="store_true", help="report one run and never fail")
    parser.add_argument("--step", action="store_true", help="report one CI step and never fail")
    parser.add_argument("--ci", action="store_true", help="report CI step folders and the runs of the test step")
    parser.add_argument("--start", type=int, default=0, help="start of the CI run, seconds since the epoch")
    parser.add_argument("--runs", nargs="*", default=[], help="run folders of the test step")
    parser.add_argument("folders", nargs="*")
    args = parser.parse_args()

    if args.step:
        for folder in args.folders:
            report_step(folder)
        return 0

    try:
        known = read_known()
    except KnownFileError as error:
        # a single run is still reported, and the summary that follows fails
        print(f"FAIL {error}")
        if not args.run:
            return 1
        known = {}
    if args.ci:
        total_passed, total_failed, total_skipped, notes = report_ci(args.folders, args.runs, args.start, known)
        if notes:
            print(f"{len(notes)} known failures, not counted (doc/known_issues.rst):")
            for item in notes:
                print(f"  {item}")
        line = f"{total_passed} passed, {total_failed} failed"
        if total_skipped:
            line += f", {total_skipped} skipped"
        print(line)
        return 0 if total_failed == 0 and total_passed > 0 else 1

    total_passed = total_failed = total_skipped = 0
    total_known = []
    for folder in args.folders:
        passed, failed, skipped, problems, expected = read_run(folder, known)
        total_known += [f"{'/'.join(Path(folder).parts[-2:])} {e}" for e in expected]
        total_passed += passed
        total_failed += failed
        total_skipped += skipped
        run = "/".join(Path(folder).parts[-2:])
        if args.run or problems:
            verdict = "FAIL" if problems else "PASS"
            print(f"{verdict} {run}: {passed} passed, {failed} failed{seconds_of(folder)}")
            for problem in problems:
                print(f"  {problem}, see {folder}/log")
        for item in expected:
            print(f"KNOWN {run}: {item}")
    if args.run:
        return 0

    if total_known:
        print(f"{len(total_known)} known failures, not counted (doc/known_issues.rst):")
        for item in total_known:
            print(f"  {item}")
    line = f"{total_passed} passed, {total_failed} failed"
    if total_skipped:
        line += f", {total_skipped} skipped"
    print(line)
    return 0 if total_failed == 0 and total_passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
