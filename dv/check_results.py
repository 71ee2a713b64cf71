"""Reads the results of cocotb runs and fails on anything but a clean pass.

A run passes only if its simulator exited 0, its log holds no HDL error line and
its results file lists at least one test and no failure. A missing results file, a crash, a time-out or a
failed build counts as one failure of the run. A run folder holding a file
expected_error names the one assertion that the run must fire: it passes only if
that assertion's error is logged and no other, and the simulator may then exit 1.
"""

import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

EXIT_MEANING = {"124": "timed out", "build": "build failed"}

# tests that fail for a reason listed in doc/known_issues.rst: reported, never passed,
# and kept out of the failure count; a crash or HDL error of their run still fails
KNOWN_FILE = Path(__file__).resolve().parent / "known_failures.txt"


def read_known():
    known = {}
    if KNOWN_FILE.exists():
        for line in KNOWN_FILE.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                run, test, reason = line.split(None, 2)
                known[(run, test)] = reason
    return known


def read_run(folder, known=None):
    """Return (passed, failed, skipped, problems, known failures) of one run folder."""
    folder = Path(folder)
    known = known or {}
    run_name = folder.parts[-2] if len(folder.parts) > 1 else folder.name
    problems = []
    expected = []
    passed = failed = skipped = 0

    expect_file = folder / "expected_error"
    expect = expect_file.read_text().strip() if expect_file.exists() else None

    exit_file = folder / "exit_code"
    code = exit_file.read_text().strip() if exit_file.exists() else "missing"
    if code != "0" and not (expect and code == "1"):
        problems.append(f"simulator exit {code} ({EXIT_MEANING.get(code, 'crash or HDL error')})")

    # an assertion that fails under cocotb does not always change the exit code
    log = folder / "log"
    fired = False
    if log.exists():
        with open(log, errors="replace") as text:
            for line in text:
                if line.startswith("ERROR: ") or "%Error" in line:
                    if expect and line.rstrip().endswith(f".{expect}: {expect}"):
                        fired = True
                        continue
                    problems.append(f"HDL error in log: {line.strip()[:160]}")
                    break
    if expect and not fired:
        problems.append(f"expected assertion {expect} did not fire")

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
            if case.find("failure") is not None or case.find("error") is not None:
                if (run_name, name) in known:
                    expected.append(f"{name}: {known[(run_name, name)]}")
                    continue
                failed += 1
                problems.append(f"test {name} failed")
            elif case.find("skipped") is not None:
                skipped += 1
            else:
                passed += 1

    if problems and failed == 0:
        failed = 1
    return passed, failed, skipped, problems, expected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", action="store_true", help="report one run and never fail")
    parser.add_argument("folders", nargs="*")
    args = parser.parse_args()

    known = read_known()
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
            print(f"{verdict} {run}: {passed} passed, {failed} failed")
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
