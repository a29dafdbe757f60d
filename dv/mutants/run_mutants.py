#!/usr/bin/env python3
"""Run each test once unmutated (or take its CI check's verdict), then apply each mutant of the given
units to a copy of the tree and run its test; a survivor fails."""
import csv
import pathlib
import re
import shutil
import signal
import concurrent.futures
import os
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
# A kill is the test's own verdict: a FAIL line, a failed assertion, a $fatal or the cycle watchdog
KILLED = re.compile(r"^FAIL|Assertion failed|\$fatal|watchdog", re.MULTILINE | re.IGNORECASE)
BUILD_ERROR = re.compile(r"^%Error(-[A-Z]+)?: [^\[]*:\d+:\d+:", re.MULTILINE)
# Wall-clock limit of one mutant's build and run (MUTANT_TIMEOUT). A package line rebuilds the whole
# testbench, which can take over 900 s under the load of a full CI run.
TIMEOUT_SECONDS = int(os.environ.get("MUTANT_TIMEOUT", 1800))
# Folder of the CI checks' results (.ci/run sets it), and how long a baseline waits there for one
CI_RESULTS = os.environ.get("MUTANT_CI_RESULTS")
CI_WAIT_SECONDS = int(os.environ.get("MUTANT_CI_WAIT", 3600))
MAX_WAIVERS = 2
CI_CHECKS = set()


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns(".git", "build", "obj"))


def locate(row):
    """Line number of the row's old text: its own line, or the one line of its file that carries the text
    now, since other edits move lines. None when the text is gone or not unique."""
    path = ROOT / row["file"]
    if not path.exists():
        return None
    lines = [line.strip() for line in path.read_text().splitlines()]
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    found = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return found[0] if len(found) == 1 else None


def test_target(row):
    """The row's test, or its focused variant <test>-mutant where the unit makefile has one"""
    variant = row["test"] + "-mutant"
    probe = subprocess.run(["make", "-n", "-s", variant], cwd=ROOT, capture_output=True, text=True)
    return variant if probe.returncode == 0 else row["test"]


def run_target(work, target):
    """Exit status and log of one make target in a copy, or None for the status on a time-out"""
    # The test runs in its own process group, so that a time-out stops the compilers it started too
    process = subprocess.Popen(["make", "-s", target], cwd=work, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, log


def ci_checks():
    """The targets that .ci/run also runs as checks of their own on this tree"""
    listing = subprocess.run(["make", "-s", "checks"], cwd=ROOT, capture_output=True, text=True).stdout
    return {check.removeprefix("known:").split("@")[0] for check in listing.split()}


def ci_verdict(target):
    """The verdict of the CI check of the same name, once its result is written"""
    result = pathlib.Path(CI_RESULTS) / f"{target}.result"
    waited = 0
    while waited < CI_WAIT_SECONDS:
        words = result.read_text().split() if result.exists() else []
        if words:
            log = pathlib.Path(CI_RESULTS) / f"{target}.log"
            return ("passed" if words[0] == "pass" else "failed"), log.read_text() if log.exists() else ""
        time.sleep(5)
        waited += 5
    return "timeout", ""


def baseline(target):
    """The target on an unmutated copy, which must pass before any of its mutants is scored. Under CI a
    target that is also a check of its own is not run a second time, and its check's verdict is taken."""
    if target in CI_CHECKS:
        return ci_verdict(target)
    work = ROOT / "build/mutants" / ("base-" + target)
    copy_tree(work)
    status, log = run_target(work, target)
    if status is None:
        return "timeout", log
    return ("passed" if status == 0 else "failed"), log


def run(row):
    work = ROOT / "build/mutants" / row["id"]
    copy_tree(work)
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = row["at"]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    status, log = run_target(work, row["target"])
    if status is None:
        return "timeout (no kill)", ""
    if status != 0 and KILLED.search(log):
        return "killed", log
    if status != 0 and BUILD_ERROR.search(log):
        return "build error (no kill)", log
    if status != 0:
        return "failed without verdict (no kill)", log
    return "survived", log


def schedule(targets, rows, workers, broken, outcomes):
    """Run every baseline and then each row whose test passed unmutated, on a fixed number of workers.
    A test's rows are queued as soon as its own baseline passes, so no worker waits for the slowest
    baseline. Tests with the most rows go first, because their rows are the longest chain."""
    by_target = {}
    for row in rows:
        by_target.setdefault(row["target"], []).append(row)
    order = sorted(targets, key=lambda target: -len(by_target.get(target, [])))
    (ROOT / "build/mutants").mkdir(parents=True, exist_ok=True)
    waiting = [("baseline", target) for target in order if target not in CI_CHECKS]
    running = {}
    # Baselines taken from CI checks only wait for a file, so they hold no worker
    watched = [target for target in order if target in CI_CHECKS]
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(watched))) as watch:
        for target in watched:
            running[watch.submit(baseline, target)] = ("baseline", target, time.monotonic())
        while waiting or running:
            while waiting and len(running) - len(watched) < workers:
                kind, item = waiting.pop(0)
                task = baseline if kind == "baseline" else run
                running[pool.submit(task, item)] = (kind, item, time.monotonic())
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item, start = running.pop(future)
                if kind == "baseline" and item in watched:
                    watched.remove(item)
                took = f"{time.monotonic() - start:.0f} s"
                if kind == "baseline":
                    verdict, log = future.result()
                    (ROOT / "build/mutants" / f"base-{item}.log").write_text(log)
                    print(f"  {item} unmutated: {verdict} ({took})", flush=True)
                    if verdict != "passed":
                        broken[item] = verdict
                        continue
                    # Baselines still waiting keep their place ahead of these rows
                    rest = [job for job in waiting if job[0] == "row"]
                    ahead = [job for job in waiting if job[0] == "baseline"]
                    rest += [("row", row) for row in by_target.get(item, [])]
                    rest.sort(key=lambda job: -len(by_target[job[1]["target"]]))
                    waiting = ahead + rest
                else:
                    outcomes[item["id"]] = future.result()
                    print(f"  {item['id']} {outcomes[item['id']][0]} ({took})", flush=True)


def main():
    units = set(sys.argv[1:])
    with TABLE.open() as handle:
        table = csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t")
        table_rows = list(table)
    rows = [row for row in table_rows if not units or row["unit"] in units or row["id"] in units]
    if not rows:
        print("no mutants for", " ".join(sorted(units)))
        return 1

    # A row whose text is not found has no verdict and stops the run before any build
    lost = []
    for row in rows:
        row["at"] = locate(row)
        row["target"] = test_target(row)
        if row["at"] is None:
            lost.append(row)
        elif row["at"] != int(row["line"]):
            print(f"{row['id']} {row['file']}: old text now on line {row['at']} (table says {row['line']})")
    for row in lost:
        print(f"ERROR {row['id']}: old text not found once in {row['file']}: {row['old']}")
    if lost:
        print(f"{len(lost)} rows of the table no longer match the RTL: update their path or drop and redraw them")
        return 2
    bad = 0
    global CI_CHECKS
    CI_CHECKS = ci_checks() if CI_RESULTS else set()
    workers = int(os.environ.get("MUTANT_WORKERS", max(1, (os.cpu_count() or 2) // 2)))

    # Each test runs once unmutated. A test that fails there would kill every mutant, so its rows
    # are neither run nor scored, and the run fails.
    targets = sorted({row["target"] for row in rows})
    broken = {}
    outcomes = {}
    schedule(targets, rows, workers, broken, outcomes)
    for target, verdict in sorted(broken.items()):
        print(f"FAIL {target} on the unmutated tree: {verdict}, see build/mutants/base-{target}.log")

    for row in rows:
        if row["target"] in broken:
            bad += 1
            print(f"{row['id']} {row['unit']} {row['file']}:{row['at']} {row['target']} not scored")
            continue
        outcome = outcomes[row["id"]][0]
        waived = outcome == "survived" and row["waiver"]
        if outcome != "killed" and not waived:
            bad += 1
        note = f" (waived: {row['waiver']})" if waived else ""
        (ROOT / "build/mutants" / f"{row['id']}.log").write_text(outcomes[row["id"]][1])
        print(f"{row['id']} {row['unit']} {row['file']}:{row['at']} {row['target']} {outcome}{note}")
    print(f"{len(rows) - bad} of {len(rows)} mutants killed or waived")
    # The table may waive at most two rows in all
    waivers = [row["id"] for row in table_rows if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        print(f"FAIL {len(waivers)} rows waived ({' '.join(waivers)}), at most {MAX_WAIVERS} allowed")
        bad += 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
