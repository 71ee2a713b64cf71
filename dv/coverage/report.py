#!/usr/bin/env python3
"""Line, branch and cover point coverage of rtl/ from the Verilator test runs."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
KNOWN_TYPES = {"line", "branch", "user", "covergroup"}
MIN_PERCENT = 90.0


class DataError(Exception):
    pass


def parse_lines(spec):
    """line numbers of an S field such as 12,14-16"""
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """every point of a coverage file as (fields, count)"""
    if not path.exists():
        raise DataError(f"no coverage data at {path}")
    points = []
    with open(path, errors="replace") as text:
        for number, line in enumerate(text, 1):
            line = line.rstrip("\n")
            if number == 1:
                if line != HEADER:
                    raise DataError(f"{path}:1: not a coverage file: {line[:80]}")
                continue
            match = POINT.match(line)
            if not match:
                raise DataError(f"{path}:{number}: unparsed line: {line[:120]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise DataError(f"{path}:{number}: unparsed field {item[:60]!r}")
                fields[key] = value
            kind = fields.get("t")
            if kind not in KNOWN_TYPES:
                raise DataError(f"{path}:{number}: point of unknown type {kind!r}")
            if kind in ("line", "branch") and not ("f" in fields and "l" in fields):
                raise DataError(f"{path}:{number}: point without file or line")
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    """(pattern, selector, reason) for every entry of the exclusion list"""
    if not path.exists():
        raise DataError(f"no exclusion list at {path}")
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ", 2)]
        if len(parts) != 3 or not all(parts):
            raise DataError(f"{path}:{number}: expected 'file | selector | reason'")
        pattern, selector, reason = parts
        kind = selector.split(None, 1)[0]
        if kind not in ("file", "line", "block"):
            raise DataError(f"{path}:{number}: selector must start with file, line or block")
        entries.append((number, pattern, selector, reason))
    return entries


def excluded_lines(root, relative, selector):
    """source lines of one file that a selector takes out; None for the whole file"""
    kind, _, text = selector.partition(" ")
    if kind == "file":
        return None
    source = (root / relative).read_text().splitlines()
    lines = set()
    inside = False
    for number, content in enumerate(source, 1):
        stripped = content.strip()
        if kind == "line" and stripped == text:
            lines.add(number)
        elif kind == "block":
            # a block runs from its opening line to the next end keyword or `endif at its indentation
            if not inside and stripped == text:
                inside = True
                indent = len(content) - len(content.lstrip())
                lines.add(number)
                continue
            if inside:
                lines.add(number)
                if (stripped.startswith(("end", "`endif"))
                        and len(content) - len(content.lstrip()) == indent):
                    inside = False
    return lines


def rtl_path(root, name):
    """path of a source file relative to the repository, if it is in rtl/"""
    path = Path(name)
    if not path.is_absolute():
        path = root / path
    try:
        relative = path.resolve().relative_to(root)
    except ValueError:
        return None
    return relative.as_posix() if relative.parts[0] == "rtl" else None


def cover_name(fields):
    if fields["t"] == "user":
        module = fields.get("page", "").partition("/")[2]
        return f"{module}.{fields.get('o', '?')}"
    return fields.get("h", fields.get("page", "?"))


def summarize(root, points, exclusions):
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    covers = {}
    used = set()
    cache = {}

    def excluded(relative, lines):
        for number, pattern, selector, _ in exclusions:
            if not fnmatch.fnmatch(relative, pattern):
                continue
            key = (relative, selector)
            if key not in cache:
                cache[key] = excluded_lines(root, relative, selector)
            taken = cache[key]
            if taken is None or lines & taken:
                used.add(number)
                return True
        return False

    for fields, count in points:
        kind = fields["t"]
        if kind in ("user", "covergroup"):
            name = cover_name(fields)
            covers[name] = covers.get(name, 0) + count
            continue
        relative = rtl_path(root, fields["f"])
        if relative is None:
            continue
        first = int(fields["l"])
        lines = parse_lines(fields["S"]) if fields.get("S") else {first}
        if excluded(relative, lines | {first}):
            continue
        for number in lines:
            line_hits[relative][number] = line_hits[relative].get(number, 0) + count
        if kind == "branch":
            key = (first, fields.get("n", ""), fields.get("o", ""))
            branch_hits[relative][key] = branch_hits[relative].get(key, 0) + count

    stale = [(number, pattern, selector) for number, pattern, selector, _ in exclusions
             if number not in used]
    files = {}
    for relative in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits.get(relative, {})
        branches = branch_hits.get(relative, {})
        files[relative] = (sum(1 for count in lines.values() if count), len(lines),
                           sum(1 for count in branches.values() if count), len(branches))
    return files, covers, stale


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_report(files, covers, out):
    rows = [f"{'file':44} {'lines':>13} {'%':>6}  {'branches':>11} {'%':>6}"]
    line_hit = line_total = branch_hit = branch_total = 0
    for relative, (lh, lt, bh, bt) in files.items():
        rows.append(f"{relative:44} {lh:>6}/{lt:<6} {percent(lh, lt):6.1f}  "
                    f"{bh:>5}/{bt:<5} {percent(bh, bt):6.1f}")
        line_hit += lh
        line_total += lt
        branch_hit += bh
        branch_total += bt
    rows.append(f"{'total':44} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f}  "
                f"{branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f}")
    rows.append("")
    rows.append(f"{'cover point':60} {'hits':>10}")
    for name in sorted(covers):
        rows.append(f"{name:60} {covers[name]:>10}")
    text = "\n".join(rows) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    return percent(line_hit, line_total), percent(branch_hit, branch_total)


def merge(folders, out):
    files = []
    for folder in folders:
        data = Path(folder) / "coverage.dat"
        if not data.exists():
            raise DataError(f"no coverage data in {folder}")
        files.append(str(data))
    if not files:
        raise DataError("no Verilator run to take coverage from")
    merged = out / "coverage.dat"
    merged.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *files],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0 or not merged.exists():
        raise DataError(f"verilator_coverage failed: {(result.stdout + result.stderr).strip()[:300]}")
    result = subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                             "--annotate-min", "1", str(merged)],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise DataError(f"verilator_coverage --annotate failed: {result.stderr.strip()[:300]}")
    print(f"merged {len(files)} runs into {merged}, annotated sources in {out / 'annotated'}")
    return merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--exclusions", type=Path, default=EXCLUSIONS)
    parser.add_argument("--check", action="store_true",
                        help="compare the merged data with the targets instead of merging")
    parser.add_argument("folders", nargs="*", help="run folders holding coverage.dat")
    args = parser.parse_args()
    out = args.out.resolve()
    root = args.root.resolve()

    try:
        if args.check:
            merged = out / "coverage.dat"
        else:
            out.mkdir(parents=True, exist_ok=True)
            merged = merge(args.folders, out)
        points = read_points(merged)
        exclusions = read_exclusions(args.exclusions)
        files, covers, stale = summarize(root, points, exclusions)
    except DataError as error:
        print(f"FAIL coverage: {error}")
        return 1
    if not files:
        print("FAIL coverage: no point of rtl/ in the data")
        return 1

    line_percent, branch_percent = write_report(files, covers, out)
    problems = [f"exclusion on line {number} ({pattern} | {selector}) matches no point"
                for number, pattern, selector in stale]
    if args.check:
        if line_percent < MIN_PERCENT:
            problems.append(f"line coverage {line_percent:.1f}% is below {MIN_PERCENT:.0f}%")
        if branch_percent < MIN_PERCENT:
            problems.append(f"branch coverage {branch_percent:.1f}% is below {MIN_PERCENT:.0f}%")
        if not covers:
            problems.append("no cover point in the data")
        problems += [f"cover point {name} missed" for name, hits in sorted(covers.items()) if not hits]
    for problem in problems:
        print(f"FAIL {problem}")
    if not problems:
        print("PASS coverage targets met" if args.check else "PASS coverage data read")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
