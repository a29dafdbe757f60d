#!/usr/bin/env python3
"""Print cells, area, RAM macros and worst setup paths by unit, and fail on any negative slack."""
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO = re.compile(r"^fake(ram|regfile)")
# Yosys log lines start with a time stamp
STAMP = re.compile(r"^\[\d+\.\d+\] ")
NUMBER = r"[\d.]+(?:E[+-]\d+)?"


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def unit_of(module):
    if module == "bcf_top":
        return "top"
    match = re.match(r"^bcf_(\w+)\$bcf_top\.", module)
    if not match:
        fail(f"stat: module {module} is not a unit")
    return match.group(1)


def read_stat(paths):
    """Cells, area and macros of each unit; a unit's modules are summed (bcf_link has 12)."""
    units = defaultdict(lambda: {"cells": 0, "area": 0.0, "macros": defaultdict(int), "instances": 0})
    module = None
    lines = []
    for path in paths:
        lines += [STAMP.sub("", line) for line in path.read_text().splitlines()]
    for line in lines:
        if line.startswith("=== design hierarchy"):
            module = None
            continue
        header = re.match(r"^=== (\S+) ===$", line)
        if header:
            module = header.group(1)
            units[unit_of(module)]["instances"] += 1
            continue
        if module is None:
            continue
        unit = units[unit_of(module)]
        cells = re.match(rf"^\s+(\d+)\s+{NUMBER} cells$", line)
        kind = re.match(rf"^\s+(\d+)\s+{NUMBER}\s+(\S+)$", line)
        area = re.match(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$", line)
        if cells:
            unit["cells"] += int(cells.group(1))
        elif area:
            unit["area"] += float(area.group(2))
        elif kind and MACRO.match(kind.group(2)):
            unit["macros"][kind.group(2)] += int(kind.group(1))
    if "top" not in units:
        fail("stat: no statistics for bcf_top")
    for name, unit in units.items():
        if name != "top" and (unit["cells"] == 0 or unit["area"] == 0.0):
            fail(f"stat: no cell count or area for unit {name}")
    return units


def sections(path):
    """The STA log split at its '== name' lines."""
    parts = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            parts[name] = []
        elif name is not None:
            parts[name].append(line)
    for needed in ("as mapped", "worst setup slack", "worst hold slack", "unit paths", "failing paths", "loop ing_deq",
                   "loop spray_pick", "crossings", "end"):
        if needed not in parts:
            fail(f"{path}: section '{needed}' missing")
    return parts


def json_checks(lines, where):
    """Every JSON document in lines, as the list of its checks."""
    for line in lines:
        if line.startswith(("Error", "[ERROR")):
            fail(f"{where}: {line}")
    text = "\n".join(line for line in lines if not line.startswith(("Warning", "[WARNING", "[INFO"))).strip()
    if not text:
        return []
    decoder = json.JSONDecoder()
    checks = []
    position = 0
    while position < len(text):
        while position < len(text) and text[position].isspace():
            position += 1
        if position >= len(text):
            break
        try:
            document, position = decoder.raw_decode(text, position)
        except json.JSONDecodeError as error:
            fail(f"{where}: unparsed timing report ({error})")
        checks.extend(document.get("checks", []))
    return checks


def describe(check):
    """Slack in ps, start, end and logic levels (cells between the launching and capturing ones)."""
    path = check["source_path"]
    ends = {path[0]["instance"], path[-1]["instance"]}
    instances = []
    for point in path:
        if point["instance"] and point["instance"] not in ends and point["instance"] not in instances:
            instances.append(point["instance"])
    return {
        "slack": check["slack"] * 1e12,
        "start": check["startpoint"],
        "end": check["endpoint"],
        "levels": len(instances),
    }


def worst(lines, name):
    found = re.search(r"^worst slack (max |min )?(-?[\d.]+)", "\n".join(lines), re.MULTILINE)
    total = re.search(r"^tns (max |min )?(-?[\d.]+)", "\n".join(lines), re.MULTILINE)
    if not found or not total:
        fail(f"{name}: worst slack or total negative slack not reported")
    return float(found.group(2)), float(total.group(2))


def read_timing(out):
    """Worst slacks, paths, loops and crossings of every unit from its own timing log (bcf_link has 12)."""
    timing = defaultdict(lambda: {"mapped": [], "slack": [], "hold": [], "tns": 0.0, "paths": [], "failing": [],
                                  "loops": {}, "crossings": []})
    for path in sorted(out.glob("sta-*-*.log")):
        lines = path.read_text().splitlines()
        if not lines or not lines[0].startswith("module "):
            fail(f"{path}: no module line")
        unit = unit_of(lines[0].split(" ", 1)[1])
        parts = sections(path)
        entry = timing[unit]
        entry["mapped"].append(worst(parts["as mapped"], f"{path} as mapped")[0])
        slack, tns = worst(parts["worst setup slack"], f"{path} after repair_design")
        entry["slack"].append(slack)
        entry["tns"] += tns
        entry["hold"].append(worst(parts["worst hold slack"], f"{path} hold")[0])
        entry["paths"] += [describe(check) for check in json_checks(parts["unit paths"], f"{path} unit paths")]
        entry["failing"] += [describe(check) for check in json_checks(parts["failing paths"], f"{path} failing")]
        for loop in ("loop ing_deq", "loop spray_pick"):
            found = [describe(check) for check in json_checks(parts[loop], f"{path} {loop}")]
            if found:
                entry["loops"][loop] = found[0]
        entry["crossings"] += [line.split() for line in parts["crossings"] if line.startswith("crossing ")]
    return timing


def main():
    out = Path(sys.argv[1])
    groups = sys.argv[2].split()
    target = " ".join(sys.argv[3:])
    for group in groups:
        for report in ("stat", "memories", "check"):
            if not (out / f"{report}-{group}.txt").exists():
                fail(f"{report}-{group}.txt missing")
    units = read_stat([out / f"stat-{group}.txt" for group in groups])
    timing = read_timing(out)
    for unit in units:
        if unit != "top" and unit not in timing:
            fail(f"no timing log for unit {unit}")

    print(f"Synthesis of bcf_top ({target}), each unit timed alone at the slow corner, clk 2,222 ps, pclk 5,000 ps")
    print(f"{'unit':<12} {'cells':>9} {'area um2':>12} {'mapped ps':>9} {'worst ps':>9} {'TNS ps':>10} {'hold ps':>8}  "
          "RAM macros")
    total_cells = 0
    total_area = 0.0
    for name in sorted(units, key=lambda unit: (unit == "top", unit)):
        unit = units[name]
        entry = timing.get(name)
        mapped = f"{min(entry['mapped']):.0f}" if entry else "-"
        worst_slack = f"{min(entry['slack']):.0f}" if entry else "not timed"
        tns = f"{entry['tns']:.0f}" if entry else "-"
        hold = f"{min(entry['hold']):.0f}" if entry else "-"
        macros = ", ".join(f"{count} {macro}" for macro, count in sorted(unit["macros"].items())) or "-"
        count = f" (x{unit['instances']})" if unit["instances"] > 1 else ""
        print(f"{name + count:<12} {unit['cells']:>9} {unit['area']:>12.0f} {mapped:>9} {worst_slack:>9} {tns:>10} "
              f"{hold:>8}  {macros}")
        total_cells += unit["cells"]
        total_area += unit["area"]
    print(f"{'total':<12} {total_cells:>9} {total_area:>12.0f}")
    print("mapped: worst slack as Yosys left it; worst, TNS and hold: after repair_design, ideal clocks. Unit ports "
          "are budgeted a third of the period each side; the glue of bcf_top (top) is not timed.")

    print("\nWorst setup paths by unit (slack ps, logic levels, start -> end)")
    for name in sorted(timing):
        for path in sorted(timing[name]["paths"], key=lambda path: path["slack"])[:3]:
            print(f"{name:<12} {path['slack']:>7.0f} {path['levels']:>3}  {path['start']} -> {path['end']}")

    print("\nEndpoints with negative slack by unit")
    for name in sorted(timing):
        found = timing[name]["failing"]
        if not found:
            continue
        limit = " (report limit reached)" if len(found) >= 5000 else ""
        print(f"{name:<12} {len(found):>6}{limit}, listed in {out}/failing-{name}.txt")
        with (out / f"failing-{name}.txt").open("w") as handle:
            handle.write("slack_ps\tlevels\tstart\tend\n")
            for path in sorted(found, key=lambda path: path["slack"]):
                handle.write(f"{path['slack']:.0f}\t{path['levels']}\t{path['start']}\t{path['end']}\n")

    print("\nLoops closed in one cycle")
    for unit, loop in (("ing_buf", "loop ing_deq"), ("spray", "loop spray_pick")):
        if unit not in timing:
            continue
        path = timing[unit]["loops"].get(loop)
        if path is None:
            fail(f"{loop}: no path found in {unit}")
        verdict = "closes" if path["slack"] >= 0 else "FAILS"
        print(f"{loop[5:]:<12} {path['slack']:>7.0f} {path['levels']:>3}  {path['start']} -> {path['end']}  {verdict}")

    # The APB handshake and the buses it holds end in bcf_regs
    print("\nClock crossings in bcf_regs (clk and pclk, slack ps against the bound of each direction)")
    crossings = timing.get("regs", {"crossings": []})["crossings"]
    print(f"{len(crossings)} endpoints")
    for line in crossings:
        print(f"  {' '.join(line[1:])}")

    memories = []
    for group in groups:
        memories += [line.split() for line in (out / f"memories-{group}.txt").read_text().splitlines()
                     if line.startswith("memory ")]
    large = [line for line in memories if int(line[5]) > 4096]
    print(f"\nArrays left in flops: {len(memories)}, {len(large)} over 4,096 bits")
    for line in large:
        print(f"  {line[1]} {line[2]} {line[3]} x {line[4]}")

    # Any negative slack fails the run, after the whole report is printed
    misses = []
    for name in sorted(timing):
        entry = timing[name]
        if min(entry["slack"]) < 0:
            misses.append(f"{name} setup {min(entry['slack']):.0f} ps")
        if min(entry["hold"]) < 0:
            misses.append(f"{name} hold {min(entry['hold']):.0f} ps")
        misses += [f"{name} {loop[5:]} loop {path['slack']:.0f} ps" for loop, path in entry["loops"].items()
                   if path["slack"] < 0]
    misses += [f"crossing {line[1]} to {line[2]} at {line[3]} {line[4]} ps" for line in crossings
               if float(line[4]) < 0]
    if misses:
        fail(f"{len(misses)} timing misses: " + "; ".join(misses))
    print("\nPASS: every unit meets setup and hold at the slow corner")


if __name__ == "__main__":
    main()
