"""Reads the results of cocotb runs and fails on anything but a clean pass.

A run passes only if its simulator exited 0, its log holds no HDL error line and
its results file lists at least one test and no failure. A missing results file, a crash, a time-out or a
failed build counts as one failure of the run.
"""

import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

EXIT_MEANING = {"124": "timed out", "build": "build failed"}


def read_run(folder):
    """Return (passed, failed, skipped, problems) of one run folder."""
    folder = Path(folder)
    problems = []
    passed = failed = skipped = 0

    exit_file = folder / "exit_code"
    code = exit_file.read_text().strip() if exit_file.exists() else "missing"
    if code != "0":
        problems.append(f"simulator exit {code} ({EXIT_MEANING.get(code, 'crash or HDL error')})")

    # an assertion that fails under cocotb does not always change the exit code
    log = folder / "log"
    if log.exists():
        with open(log, errors="replace") as text:
            for line in text:
                if line.startswith("ERROR: ") or "%Error" in line:
                    problems.append(f"HDL error in log: {line.strip()[:160]}")
                    break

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
                failed += 1
                problems.append(f"test {name} failed")
            elif case.find("skipped") is not None:
                skipped += 1
            else:
                passed += 1

    if problems and failed == 0:
        failed = 1
    return passed, failed, skipped, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", action="store_true", help="report one run and never fail")
    parser.add_argument("folders", nargs="*")
    args = parser.parse_args()

    total_passed = total_failed = total_skipped = 0
    for folder in args.folders:
        passed, failed, skipped, problems = read_run(folder)
        total_passed += passed
        total_failed += failed
        total_skipped += skipped
        run = "/".join(Path(folder).parts[-2:])
        if args.run or problems:
            verdict = "FAIL" if problems else "PASS"
            print(f"{verdict} {run}: {passed} passed, {failed} failed")
            for problem in problems:
                print(f"  {problem}, see {folder}/log")
    if args.run:
        return 0

    line = f"{total_passed} passed, {total_failed} failed"
    if total_skipped:
        line += f", {total_skipped} skipped"
    print(line)
    return 0 if total_failed == 0 and total_passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
