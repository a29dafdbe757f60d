#!/usr/bin/env python3
"""Apply each mutant of the given units to a copy of the tree and run its test; a survivor fails."""
import csv
import pathlib
import re
import shutil
import concurrent.futures
import os
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
# A kill is the test's own verdict: a FAIL line, a failed assertion, a $fatal or the cycle watchdog
KILLED = re.compile(r"^FAIL|Assertion failed|\$fatal|watchdog", re.MULTILINE | re.IGNORECASE)
BUILD_ERROR = re.compile(r"^%Error(-[A-Z]+)?: [^\[]*:\d+:\d+:", re.MULTILINE)
TIMEOUT_SECONDS = 900


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns(".git", "build", "obj"))


def run(row):
    work = ROOT / "build/mutants" / row["id"]
    copy_tree(work)
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "line gone", ""
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    try:
        result = subprocess.run(["make", "-s", row["test"]], cwd=work, capture_output=True, text=True,
                                timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        return "timeout (no kill)", ""
    log = result.stdout + result.stderr
    if result.returncode != 0 and KILLED.search(log):
        return "killed", log
    if result.returncode != 0 and BUILD_ERROR.search(log):
        return "build error (no kill)", log
    if result.returncode != 0:
        return "failed without verdict (no kill)", log
    return "survived", log


def interleaved(rows):
    """Rows taken one test at a time, so that mutants of one testbench do not build side by side and
    each build finds the files that an earlier mutant of its testbench left in ccache."""
    by_test = {}
    for row in rows:
        by_test.setdefault(row["test"], []).append(row)
    queues = sorted(by_test.values(), key=len, reverse=True)
    order = []
    while any(queues):
        for queue in queues:
            if queue:
                order.append(queue.pop(0))
    return order


def main():
    units = set(sys.argv[1:])
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if not units or row["unit"] in units]
    if not rows:
        print("no mutants for", " ".join(sorted(units)))
        return 1
    bad = 0
    workers = max(1, (os.cpu_count() or 2) // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        outcomes = dict(zip((row["id"] for row in interleaved(rows)), pool.map(run, interleaved(rows))))
    outcomes = [outcomes[row["id"]] for row in rows]
    for row, (outcome, _) in zip(rows, outcomes):
        waived = outcome == "survived" and row["waiver"]
        if outcome != "killed" and not waived:
            bad += 1
        note = f" (waived: {row['waiver']})" if waived else ""
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}{note}")
    print(f"{len(rows) - bad} of {len(rows)} mutants killed or waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
