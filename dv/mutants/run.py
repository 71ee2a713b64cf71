#!/usr/bin/env python3
"""Runs each row of the mutant table against its test, on a copy of the tree.

A row passes when its test fails on the mutated copy (a failed check, a cycle
watchdog or an assertion), when it is proved equivalent, or when it is waived.
A survivor without a waiver, a wall-clock time-out and a run that could not be
judged fail the check. A copy that does not build, or a line that is gone,
takes the row out of the table, which --update-table records.

Each test must first pass on the unmutated tree. With --baseline that run is
taken from the test runs already made, with --in-tree it is made in the tree's
own build/test, where the test step takes it as its own, and otherwise it is
made on a copy. A mutant run stops at its first failed test or HDL error, and
rows whose runs take longest start first.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.csv"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
MAX_WAIVED = 2
COPIED = ["Makefile", "tools", "syn", "pnr", "dv", "rtl"]
SKIPPED = shutil.ignore_patterns("build", "__pycache__", "sim_build", "results.xml", "*.pyc")
FAILED_TEST = re.compile(r"cocotb\.regression\s+(\S+) failed")
# the lines that dv/check_results.py counts as an HDL error, such as a failed assertion
HDL_ERROR = re.compile(r"^ERROR: |%Error")


def read_table(path):
    if not path.exists():
        sys.exit(f"no mutant table at {path}")
    with path.open(newline="") as handle:
        lines = handle.readlines()
    notes = [line for line in lines if line.startswith("#")]
    rows = list(csv.DictReader(line for line in lines if not line.startswith("#")))
    for row in rows:
        if list(row.keys()) != COLUMNS:
            sys.exit(f"{path}: columns are {list(row.keys())}, expected {COLUMNS}")
    return notes, rows


def write_table(path, notes, rows):
    with path.open("w", newline="") as handle:
        handle.writelines(notes)
        writer = csv.DictWriter(handle, COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def make_copy(source, dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in COPIED:
        path = source / name
        if path.is_dir():
            shutil.copytree(path, dest / name, ignore=SKIPPED, symlinks=True)
        elif path.exists():
            shutil.copy2(path, dest / name)
        else:
            raise FileNotFoundError(path)


def find_line(lines, number, old):
    """the line that holds the old text, nearest to the recorded one; (number, problem)

    Other changes move the recorded lines, so a line that no longer reads as
    the old text is looked for in the whole file. Two places equally near
    are no answer.
    """
    if number <= len(lines) and lines[number - 1].strip() == old:
        return number, None
    found = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
    if not found:
        return None, "line gone: the old text is no longer in the file"
    nearest = min(abs(place - number) for place in found)
    closest = [place for place in found if abs(place - number) == nearest]
    if len(closest) > 1:
        return None, (f"ambiguous: the old text is on lines {closest[0]} and {closest[1]}, "
                      f"equally near line {number}")
    return closest[0], None


def apply(copy, row):
    """put the row's new text on its line; (line number, None) or (None, why it can't be applied)"""
    path = copy / row["file"]
    if not path.exists():
        return None, "line gone: file missing"
    lines = path.read_text().split("\n")
    number, problem = find_line(lines, int(row["line"]), row["old"])
    if problem:
        return None, problem
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return number, None


def session_members(session):
    """process ids of one session, read from /proc"""
    members = []
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            # the fields after the command name, which may hold spaces, start with state and parent
            fields = (entry / "stat").read_text().rpartition(")")[2].split()
        except OSError:
            continue
        if len(fields) > 3 and int(fields[3]) == session:
            members.append(int(entry.name))
    return members


def stop_session(process):
    """end a process started in a session of its own, and everything it started

    timeout(1) puts the simulator in a process group of its own, so signalling
    make's group alone left the simulator running to the end of its module.
    Every process of the session is signalled instead.
    """
    for sig, grace in ((signal.SIGTERM, 20), (signal.SIGKILL, 10)):
        for pid in session_members(process.pid):
            try:
                os.kill(pid, sig)
            except ProcessLookupError:
                pass
        deadline = time.monotonic() + grace
        while time.monotonic() < deadline:
            if process.poll() is not None and not session_members(process.pid):
                return
            time.sleep(0.2)
    process.wait()


def run_test(copy, test, venv, timeout, sim, seed, first_failure=True):
    """make the test on one simulator in the copy; (outcome, detail, seconds)

    With first_failure cocotb ends the run at its first failed test, and a run
    that logs an HDL error is stopped there. Either is already a kill, so a
    fault that hangs several tests costs one watchdog.
    """
    command = ["make", "-C", str(copy), "--no-print-directory", f"test-{test}", f"SIM={sim}",
               f"VENV={venv}", f"TEST_TIMEOUT={timeout}", "VERILATOR_BUILD_JOBS=2", f"SEED={seed}"]
    folder = copy / "build" / "test" / test / sim
    environment = {**os.environ, "MAKEFLAGS": ""}
    if first_failure:
        environment["COCOTB_MAX_FAILURES"] = "1"
    start = time.monotonic()
    stopped = None
    make_log = copy / "build" / f"make-{test}.log"
    make_log.parent.mkdir(parents=True, exist_ok=True)
    with make_log.open("w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=environment)
        while process.poll() is None:
            time.sleep(1)
            if time.monotonic() - start > timeout + 900:
                stopped = ("timeout", "make did not finish")
            elif first_failure and (folder / "log").exists():
                failed = first_failed_test(folder / "log")
                if failed:
                    stopped = ("killed", failed)
            if stopped:
                break
        # nothing of the run outlives it, whether it ended or was stopped
        stop_session(process)
    seconds = time.monotonic() - start
    if stopped:
        return (*stopped, seconds)
    if not folder.is_dir():
        return "error", f"no {sim} run of {test}, see {make_log}", seconds
    return (*judge_run(folder, sim, timeout), seconds)


def judge_run(folder, sim, timeout):
    """(outcome, detail) of a finished run folder; a clean pass is 'survived'"""
    code_file = folder / "exit_code"
    code = code_file.read_text().strip() if code_file.exists() else "missing"
    log_text = (folder / "log").read_text(errors="replace") if (folder / "log").exists() else ""
    results = folder / "results.xml"
    if code == "build":
        return "no build", f"see {folder.parents[3]}/build/verilator/*/build.log"
    # a simulator that compiles in the run fails before cocotb starts
    if code != "0" and not results.exists() and "cocotb.regression" not in log_text:
        first = next((line.strip() for line in log_text.splitlines() if "error" in line.lower()), "")
        return "no build", first[:160] or f"see {folder}/log"
    if code == "124":
        failed = first_failed_test(folder / "log")
        if failed:
            return "killed", failed
        return "timeout", f"wall-clock limit of {timeout} s"

    failures = []
    passed = 0
    if results.exists():
        try:
            for case in ET.parse(results).getroot().iter("testcase"):
                problem = case.find("failure")
                if problem is None:
                    problem = case.find("error")
                if problem is None:
                    passed += case.find("skipped") is None
                    continue
                message = (problem.get("message") or problem.text or "").strip().splitlines()
                failures.append(f"{case.get('name')}: {message[0][:120] if message else 'failed'}")
        except ET.ParseError:
            pass
    hdl_error = next((line.strip() for line in log_text.splitlines() if HDL_ERROR.search(line)), None)
    if failures:
        detail = failures[0]
        if hdl_error:
            detail += f" ({hdl_error[:120]})"
        return "killed", detail
    if hdl_error:
        return "killed", hdl_error[:160]
    if code != "0":
        return "error", f"simulator exit {code} without a failed test or HDL error, see {folder}/log"
    if passed:
        return "survived", f"{passed} tests passed"
    return "error", f"no test ran, see {folder}/log"


def first_failed_test(log_path):
    """name and message of the first test that the log reports failed, or None"""
    lines = log_path.read_text(errors="replace").splitlines()
    for index, line in enumerate(lines):
        if HDL_ERROR.search(line) and any("cocotb.regression" in other for other in lines[:index]):
            return line.strip()[:160]
        match = FAILED_TEST.search(line)
        if match:
            message = next((other.strip() for other in lines[index + 1:index + 80]
                            if re.search(r"\w+(Error|Exception)\b:", other)), "")
            return f"{match.group(1)}: {message[:160]}"
    return None


def file_list(copy, list_path):
    """sources and include folders of a Verilator file list, resolved in the copy"""
    sources, includes = [], []
    for raw in list_path.read_text().splitlines():
        entry = raw.split("//")[0].strip()
        if not entry:
            continue
        if entry.startswith("+incdir+"):
            includes.append((list_path.parent / entry[8:]).resolve())
        elif entry.startswith("-F ") or entry.startswith("-f "):
            more_sources, more_includes = file_list(copy, (list_path.parent / entry[3:].strip()).resolve())
            sources += more_sources
            includes += more_includes
        else:
            sources.append((list_path.parent / entry).resolve())
    return sources, includes


def test_lists(copy, test):
    """the file lists make gives the test, asked of make itself"""
    result = subprocess.run(["make", "-C", str(copy), "--no-print-directory", "-pn", "SIM=verilator",
                             "VENV=/nonexistent", f"test-{test}"], capture_output=True, text=True,
                            check=False)
    for line in result.stdout.splitlines():
        if line.startswith(f"{test}.lists :="):
            return [copy / name for name in line.split(":=", 1)[1].split()]
    return None


def own_sections(row):
    """a row's own eqy sections, and the modules that its proof reads whole

    The modules listed under [whole] are read with their logic rather than as
    black boxes, and an [unsplit] section keeps the nets whole instead of
    splitting them into bits. eqy knows neither section, so both are taken out
    here.
    """
    path = HERE / "equiv" / f"{row['id']}.eqy"
    if not path.exists():
        return "", set(), False
    kept, whole, unsplit = [], set(), False
    section = None
    for line in path.read_text().splitlines(keepends=True):
        header = re.match(r"^\s*\[(.*)\]\s*$", line)
        if header:
            section = header.group(1).strip()
        if section == "whole":
            if not header and line.strip() and not line.lstrip().startswith("#"):
                whole.update(line.split())
        elif section == "unsplit":
            unsplit = True
        else:
            kept.append(line)
    return "".join(kept), whole, unsplit


def prove(base, copy, row, seconds, cancel=None):
    """eqy on the module of the mutated file, unmutated copy against mutated copy

    A set cancel event stops the proof, whose outcome is then 'stopped'.
    """
    lists = test_lists(copy, row["test"])
    if not lists:
        return "error", f"no file lists for {row['test']}"
    text = (copy / row["file"]).read_text()
    module = re.search(r"^\s*module\s+(\w+)", text, re.M)
    if not module:
        return "error", f"no module in {row['file']}"
    own, whole, unsplit = own_sections(row)

    def read(tree):
        sources, includes = [], []
        for path in lists:
            more_sources, more_includes = file_list(tree, tree / path.relative_to(copy))
            sources += more_sources
            includes += more_includes
        sources = [path for path in sources if path.parent.name != "macros"]
        sources.append(tree / "rtl" / "macros" / "blackbox_stubs.sv")
        # every other module is a black box, so only the mutated module is compared
        others = set()
        for path in sources:
            others.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))
        others.discard(module.group(1))
        others.difference_update(whole)
        flags = " ".join(f"-I {path}" for path in dict.fromkeys(includes))
        boxes = " ".join(f"--blackboxed-module {name}" for name in sorted(others))
        return (f"read_slang -D SYNTHESIS {flags} {boxes} --top {module.group(1)} "
                + " ".join(str(path) for path in dict.fromkeys(sources)))

    job = copy / "equiv"
    job.mkdir(exist_ok=True)
    prepare = "\n".join([f"prep -top {module.group(1)}", *([] if unsplit else PROOF_PREPARE)])
    config = (f"[gold]\n{read(base)}\n{prepare}\n\n"
              f"[gate]\n{read(copy)}\n{prepare}\n\n"
              f"[strategy induction]\nuse sby\nengine smtbmc yices\ndepth {PROOF_DEPTH}\n\n")
    if not unsplit:
        config += "[collect *]\n" + "\n".join(PROOF_COLLECT) + "\n"
    # a row's own sections, such as nets left unmatched, go after the generated ones
    if own:
        config += "\n" + own
    (job / "mutant.eqy").write_text(config)

    # a proof waits for a slot, and its time starts once it has one
    while not PROOF_SLOTS.acquire(timeout=1):
        if cancel is not None and cancel.is_set():
            return "stopped", "the test killed the mutant"
    try:
        return run_proof(job, seconds, cancel)
    finally:
        PROOF_SLOTS.release()


def run_proof(job, seconds, cancel):
    """eqy on the job written in the folder; (outcome, detail)"""
    start = time.monotonic()
    with (job / "eqy.log").open("w") as log:
        process = subprocess.Popen(["eqy", "-f", "-j", str(PROOF_JOBS), "mutant.eqy"], cwd=job, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True,
                                   env={**os.environ, "TMPDIR": "/tmp"})
        while process.poll() is None:
            time.sleep(1)
            if cancel is not None and cancel.is_set():
                stop_session(process)
                return "stopped", "the test killed the mutant"
            if time.monotonic() - start > seconds:
                stop_session(process)
                return "timeout", f"eqy did not finish in {seconds} s"
        code = process.returncode
        stop_session(process)
    taken = time.monotonic() - start
    if code == 0 and "Successfully proved designs equivalent" in (job / "eqy.log").read_text():
        return "equivalent", f"proved by eqy in {taken:.0f} s"
    return "not proved", f"eqy exit {code} after {taken:.0f} s, see {job}/eqy.log"


# a cell keeps its output bits in one partition, so a cell over 64 bits drew
# a whole array's logic into every partition that read a slice of it. such
# cells are cut into single bits before partitioning, undefined values kept,
# and every net is split into bits.
PROOF_PREPARE = [
    "techmap r:WIDTH>64 r:Y_WIDTH>64",
    "opt_expr -keepdc",
    "opt_clean",
    "splitnets -ports",
]


def bit_runs(size, count):
    """collect rules that join the bits of each split net in aligned runs of size"""
    rules = []
    for first in range(0, size * count, size):
        indices = "|".join(str(index) for index in range(first, first + size))
        rules.append(rf"group /(.*)\[{first}\]/ /\1\[({indices})\]/")
    return rules


# a run of 128 bits never cuts a 32 or 64-bit lane, whose narrow cells would
# otherwise chain neighbouring runs into one partition. one partition a bit
# cost a process a bit, and partitions of 800 bits and more took minutes.
PROOF_COLLECT = bit_runs(128, 64)
PROOF_DEPTH = 10
PROOF_SECONDS = 1800
# processes of one proof, and proofs at once
PROOF_JOBS = 2
PROOFS_AT_ONCE = 2
PROOF_SLOTS = threading.Semaphore(PROOFS_AT_ONCE)


def run_ordered(tasks, jobs):
    """run tasks on jobs threads and return their results by name

    tasks maps a name to (cost, need, function). A task starts once the task
    named by need has finished, and of the tasks that can start the one of
    highest cost goes first. costs are tuples, compared element by element.
    cost and function are given the results so far, of baselines by test name.
    """
    waiting = dict(tasks)
    results = {}
    by_test = {}
    errors = []
    ready = threading.Condition()

    def worker():
        while True:
            with ready:
                while True:
                    startable = [name for name, (_, need, _) in waiting.items()
                                 if need is None or need in results]
                    if startable or not waiting:
                        break
                    ready.wait()
                if not waiting:
                    return
                name = max(startable, key=lambda name: waiting[name][0](by_test))
                _, _, function = waiting.pop(name)
            try:
                result = function(by_test)
            except BaseException as error:
                errors.append(error)
                result = None
            with ready:
                results[name] = result
                if name[0] == "baseline":
                    by_test[name[1]] = result
                ready.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if errors:
        raise errors[0]
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--root", type=Path, default=ROOT, help="tree whose rtl/ and dv/ are copied")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--venv", type=Path, default=Path(os.environ.get("VENV", ROOT / "build" / "venv")))
    parser.add_argument("--sim", default="verilator", help="simulator of the runs, as make's SIM takes it")
    parser.add_argument("--units", nargs="*", help="only the rows of these units")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--prove", action="store_true", help="also try eqy on every survivor")
    parser.add_argument("--recorded-proofs", action="store_true",
                        help="take the proof of a row recorded as equivalent from its status instead of proving it again")
    parser.add_argument("--jobs", type=int, default=1, help="rows run at once")
    parser.add_argument("--seed", default="1", help="seed of the runs, as make's SEED takes it")
    parser.add_argument("--baseline", type=Path, metavar="DIR",
                        help="take each test's unmutated run from DIR/TEST/SIM instead of running it")
    parser.add_argument("--in-tree", action="store_true",
                        help="make each test's unmutated run in the tree's own build/test instead of a copy")
    parser.add_argument("--timeout", type=int, default=3600, help="time limit of an unmutated run, in seconds")
    parser.add_argument("--list-tests", action="store_true", help="print the tests of the chosen rows and stop")
    parser.add_argument("--update-table", nargs="?", type=Path, const=True, metavar="PATH",
                        help="write each outcome into the status column, of the table or of a copy at PATH")
    args = parser.parse_args()
    root = args.root.resolve()
    build = args.build.resolve()
    venv = args.venv.resolve()

    notes, rows = read_table(args.table)
    chosen = [row for row in rows
              if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)]
    waived = [row for row in rows if row["status"].startswith("waived")]
    failed = []
    if len(waived) > MAX_WAIVED:
        failed.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    if not chosen:
        sys.exit("no row to run")
    if args.list_tests:
        print("\n".join(sorted({row["test"] for row in chosen if not row["status"].startswith("removed")})))
        return 0
    if not (venv / "bin" / "python").exists():
        sys.exit(f"no Python in {venv}; give --venv or VENV")

    # every test must pass on the unmutated tree first
    base = build / "base"
    make_copy(root, base)
    tests = sorted({row["test"] for row in chosen if not row["status"].startswith("removed")})

    def baseline(test):
        if args.baseline:
            folder = args.baseline.resolve() / test / args.sim
            if not (folder / "exit_code").exists():
                return "error", f"no finished run in {folder}", 0.0
            seconds = (folder / "seconds").read_text().strip() if (folder / "seconds").exists() else ""
            return (*judge_run(folder, args.sim, 0), float(seconds) if seconds.isdigit() else 0.0)
        return run_test(root if args.in_tree else base, test, venv, args.timeout, args.sim, args.seed,
                        first_failure=False)

    def run_baseline(test, _):
        outcome, detail, seconds = baseline(test)
        print(f"baseline {test}: {'pass' if outcome == 'survived' else outcome} in {seconds:.0f} s"
              + ("" if outcome == "survived" else f" ({detail})"), flush=True)
        return outcome, seconds

    def prepare(row):
        """the row's mutated copy; (copy, None) or (None, (outcome, problem))"""
        copy = build / row["id"]
        make_copy(root, copy)
        number, problem = apply(copy, row)
        if problem:
            print(f"{row['id']}: {problem}", flush=True)
            return None, ("line gone" if problem.startswith("line gone") else "error", problem)
        if number != int(row["line"]):
            print(f"{row['id']}: line {row['line']} is now line {number} of {row['file']}", flush=True)
        return copy, None

    def mutate(row, done):
        started = time.monotonic()
        if row["status"].startswith("removed"):
            return (row, "removed", row["status"], 0.0)
        copy, problem = prepared.pop(row["id"], None) or prepare(row)
        if problem:
            return (row, *problem, 0.0)
        proof = proving.get(row["id"])
        outcome, seconds = done[row["test"]]
        if outcome != "survived":
            if proof:
                proof[0].set()
            return (row, "error", f"{row['test']} does not pass unmutated", 0.0)
        limit = max(300, int(10 * seconds))

        outcome, detail, seconds = run_test(copy, row["test"], venv, limit, args.sim, args.seed)
        detail = re.sub(r"\S*/rtl/", "rtl/", detail)
        if outcome != "no build":
            shutil.rmtree(copy / "build" / "verilator", ignore_errors=True)
        if proof and outcome != "survived":
            proof[0].set()
        if outcome == "survived" and args.recorded_proofs and row["status"].startswith("equivalent"):
            outcome, detail = "equivalent", "proof recorded in the table"
        elif outcome == "survived" and (proof or args.prove):
            proved, proof_detail = proof[1].result() if proof else prove(base, copy, row, PROOF_SECONDS)
            outcome, detail = ("survived", detail) if proved == "not proved" else (proved, proof_detail)
        elif proof:
            proof[1].result()
        total = time.monotonic() - started
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: "
              f"{outcome} in {total:.0f} s (test {seconds:.0f} s), {detail}", flush=True)
        return (row, outcome, detail, total)

    # every unmutated run goes ahead of every row. ranked with the rows, a
    # baseline not yet started waited behind each row whose baseline had
    # finished, so the last baselines, which are also runs of the test step,
    # and their rows started only once the rows of the first tests had all
    # started. then the longest rows first: those that run their whole test,
    # then the rest by the length of their test.
    def weight(row):
        return 1 if row["status"].startswith("killed") else 4

    def cost(row, done):
        return (0, weight(row) * (done[row["test"]][1] if row["test"] in done else 0.0))

    tasks = {("baseline", test): (lambda _, test=test: (1, sum(weight(row) for row in chosen if row["test"] == test)),
                                  None, lambda done, test=test: run_baseline(test, done))
             for test in tests}
    for row in chosen:
        tasks[("row", row["id"])] = (lambda done, row=row: cost(row, done),
                                     ("baseline", row["test"]) if row["test"] in tests else None,
                                     lambda done, row=row: mutate(row, done))

    # rows recorded as equivalent are proved from the start, beside the
    # baselines and tests, because their proofs take longest
    prepared = {}
    proving = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(chosen)) as proofs:
        for row in chosen:
            if row["status"].startswith("equivalent") and not args.recorded_proofs:
                prepared[row["id"]] = prepare(row)
                copy = prepared[row["id"]][0]
                if copy:
                    cancel = threading.Event()
                    proving[row["id"]] = (cancel, proofs.submit(prove, base, copy, row, PROOF_SECONDS, cancel))
        finished = run_ordered(tasks, args.jobs)
    results = [finished[("row", row["id"])] for row in chosen]

    # verdicts
    summary = []
    for row, outcome, detail, seconds in results:
        status = row["status"]
        if outcome == "killed":
            verdict, new_status = "pass", f"killed: {detail}"
        elif outcome == "equivalent":
            verdict, new_status = "pass", status if status.startswith("equivalent") else "equivalent: proved by eqy"
        elif outcome == "survived" and status.startswith("waived"):
            verdict, new_status = "pass", status
        elif outcome == "survived" and status.startswith("unproved"):
            # listed in the known issues: counted apart, never as a pass
            outcome, verdict, new_status = "unproved", "known", status
        elif outcome == "removed":
            verdict, new_status = "removed", status
        elif outcome in ("no build", "line gone"):
            new_status = "removed: does not build" if outcome == "no build" else f"removed: {detail}"
            verdict = "removed" if args.update_table else "fail"
            if verdict == "fail":
                failed.append(f"{row['id']}: {outcome}, record the removal with --update-table")
        else:
            verdict, new_status = "fail", f"{outcome}: {detail}"
            failed.append(f"{row['id']}: {outcome}, {detail}")
        summary.append((row, outcome, seconds, verdict))
        if args.update_table and not status.startswith(("waived", "equivalent", "removed", "unproved")):
            row["status"] = new_status
        elif (args.update_table and outcome in ("no build", "line gone")
              and status.startswith(("waived", "equivalent"))):
            row["status"] = new_status

    if args.update_table:
        write_table(args.table if args.update_table is True else args.update_table, notes, rows)

    with (build / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "test", "outcome", "seconds", "verdict"])
        for row, outcome, seconds, verdict in summary:
            writer.writerow([row["id"], row["unit"], row["test"], outcome, f"{seconds:.0f}", verdict])

    ran = [seconds for _, outcome, seconds, _ in summary if seconds]
    counts = {}
    for _, outcome, _, _ in summary:
        counts[outcome] = counts.get(outcome, 0) + 1
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
          + (f"; {sum(ran) / len(ran):.0f} s per mutant" if ran else ""))
    for line in failed:
        print(f"FAIL {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
