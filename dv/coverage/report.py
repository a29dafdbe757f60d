#!/usr/bin/env python3
"""Merge the runs' coverage data and check the RTL's line and branch figures and the test plan's cover points."""
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUT = ROOT / "build/coverage"
TARGET = 90.0


def points(path):
    """(fields, count) of every point of a Verilator coverage data file"""
    for text in path.read_text().splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(part.split("\002", 1) for part in key.split("\001") if "\002" in part)
        yield fields, int(count)


def table(name):
    rows = []
    for text in (ROOT / "dv/coverage" / name).read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            rows.append(text.split("\t"))
    return rows


def assertion_lines(path):
    """Lines inside the `ifndef SYNTHESIS sections, which hold the assertions"""
    inside, found = False, set()
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if "`ifndef SYNTHESIS" in text:
            inside = True
        if inside:
            found.add(number)
            if "`endif" in text:
                inside = False
    return found


def main():
    runs = [pathlib.Path(arg) for arg in sys.argv[1:]]
    missing = [str(run) for run in runs if not run.exists()]
    if not runs or missing:
        print("FAIL coverage: no data from", " ".join(missing) or "any run")
        return 1

    # Merge with verilator_coverage, then fold the points of every build and instance of a module into one
    OUT.mkdir(parents=True, exist_ok=True)
    merged = OUT / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(run) for run in runs], check=True)
    counts = collections.Counter()
    user = collections.Counter()
    for fields, count in points(merged):
        if fields.get("t") == "user":
            user[fields.get("o", "")] += count
        elif fields.get("f", "").startswith("rtl/") and fields.get("t") in ("line", "branch"):
            counts[(fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))] += count

    # Exclusions: file pattern, regular expression on the point's source line (or @assertions), reason. Rows
    # that start with "cover" name a cover point of the test plan instead.
    rows = table("exclusions.tsv")
    exclusions = [row for row in rows if row[0] != "cover"]
    excluded_covers = {row[1]: row[2] for row in rows if row[0] == "cover"}
    sources = {}
    kept, excluded = {}, collections.Counter()
    for point, count in counts.items():
        file, line = point[0], point[1]
        if file not in sources:
            path = ROOT / file
            sources[file] = (path.read_text().splitlines(), assertion_lines(path))
        text = sources[file][0][line - 1] if line <= len(sources[file][0]) else ""
        rule = next((row for row in exclusions if fnmatch.fnmatch(file, row[0]) and
                     (line in sources[file][1] if row[1] == "@assertions" else re.search(row[1], text))), None)
        if rule:
            excluded[(rule[0], rule[1])] += 1
        else:
            kept[point] = count

    # Figures per module, one module per file
    modules = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    uncovered = []
    for (file, line, column, kind, what), count in sorted(kept.items()):
        figure = modules[pathlib.Path(file).stem][kind]
        figure[1] += 1
        if count:
            figure[0] += 1
        else:
            uncovered.append(f"{file}:{line}:{column} {kind} {what}")
    total = {"line": [0, 0], "branch": [0, 0]}
    report = [f"{'module':24} {'line points':>18} {'branch points':>18}"]
    for name, figure in sorted(modules.items()):
        cells = []
        for kind in ("line", "branch"):
            hit, all_points = figure[kind]
            total[kind][0] += hit
            total[kind][1] += all_points
            cells.append(f"{hit}/{all_points} {100.0 * hit / all_points:5.1f}%" if all_points else "-")
        report.append(f"{name:24} {cells[0]:>18} {cells[1]:>18}")
    report.append("")
    report.append("Line points are statement blocks (case items and else-if arms are blocks of their own), branch")
    report.append("points are the two arms of every if and ?: statement.")
    for row in exclusions:
        report.append(f"excluded {row[0]} {row[1]}: {excluded[(row[0], row[1])]} points ({row[2]})")
    (OUT / "uncovered.txt").write_text("\n".join(uncovered) + "\n")

    # Cover points of the test plan, each hit at least once in some run
    failures = []
    for name, promise in table("plan.tsv"):
        if name in excluded_covers:
            report.append(f"cover {name} excluded ({excluded_covers[name]})")
            continue
        if name not in user:
            failures.append(f"cover point {name} ({promise}) is in no run's data")
        elif user[name] == 0:
            failures.append(f"cover point {name} ({promise}) was never hit")
        report.append(f"cover {name} {user[name]}")
    for kind in ("line", "branch"):
        hit, all_points = total[kind]
        share = 100.0 * hit / all_points if all_points else 0.0
        report.append(f"RTL {kind} points {hit}/{all_points} {share:.1f}% (target {TARGET:.0f}%)")
        if share < TARGET:
            failures.append(f"RTL {kind} coverage {share:.1f}% is under {TARGET:.0f}%")
    (OUT / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"{len(uncovered)} points not hit, listed in {(OUT / 'uncovered.txt').relative_to(ROOT)}")
    for failure in failures:
        print("FAIL", failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
