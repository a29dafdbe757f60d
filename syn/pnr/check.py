#!/usr/bin/env python3
"""Print one row per unit from the final reports of make pnr, and fail on any miss."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def metrics(path):
    if not path.is_file():
        raise Missing(f"{path} missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise Missing(f"{path}: {error}") from error


def metric(values, path, key):
    if key not in values:
        raise Missing(f"{path}: no {key}")
    return values[key]


def unit_checks(path):
    """Worst slacks by corner and the routed net counts that syn/pnr/final_checks.tcl wrote."""
    if not path.is_file():
        raise Missing(f"{path} missing")
    slacks = {}
    nets = None
    for line in path.read_text().splitlines():
        corner = re.fullmatch(r"corner (\w+) (setup|hold) (-?[\d.]+)", line)
        routed = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
        if corner:
            slacks[(corner.group(1), corner.group(2))] = float(corner.group(3))
        elif routed:
            nets = (int(routed.group(1)), int(routed.group(2)))
        else:
            raise Missing(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise Missing(f"{path}: no {check} slack at {corner}")
    if nets is None:
        raise Missing(f"{path}: no net count")
    return slacks, nets


def drc_count(path):
    """Violations the detailed router left, from its DRC report, which it writes empty when clean."""
    if not path.is_file():
        raise Missing(f"{path} missing")
    return sum(1 for line in path.read_text().splitlines() if line.strip().startswith("violation type:"))


def unit_row(out, unit):
    base = out / unit
    design = f"bcf_{unit}"
    logs = base / "logs" / "asap7" / design / "base"
    reports = base / "reports" / "asap7" / design / "base"
    if not (base / "flow.done").is_file():
        raise Missing(f"the flow did not finish, see {base / 'flow.log'}")
    final_path = logs / "6_report.json"
    final = metrics(final_path)
    route_path = logs / "5_2_route.json"
    route = metrics(route_path)
    slacks, (nets, unrouted) = unit_checks(reports / "6_unit_checks.rpt")
    router_drc = int(metric(route, route_path, "detailedroute__route__drc_errors"))
    report_drc = drc_count(reports / "5_route_drc.rpt")
    row = {
        "cells": int(metric(final, final_path, "finish__design__instance__count__stdcell")),
        "macros": int(metric(final, final_path, "finish__design__instance__count__macros")),
        "die": float(metric(final, final_path, "finish__design__die__area")),
        "nets": nets,
        "unrouted": unrouted,
        "drc": max(router_drc, report_drc),
        "slacks": slacks,
    }
    misses = []
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if row["drc"]:
        misses.append(f"{row['drc']} DRC violations")
    for (corner, check), slack in slacks.items():
        if slack < 0:
            misses.append(f"{check} {slack:+.1f} ps at {corner}")
    return row, misses


def main():
    if len(sys.argv) < 3:
        print("usage: check.py PNR_OUT UNIT...")
        return 2
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    slack_columns = [f"{check} {corner}" for corner in CORNERS for check in CHECKS]
    print("| Unit | Cells | Macros | Die (µm²) | Nets | Unrouted | DRC | "
          + " | ".join(f"WNS {column} (ps)" for column in slack_columns) + " | Result |")
    print("| --- " * (8 + len(slack_columns)) + "|")
    failed = False
    for unit in units:
        try:
            row, misses = unit_row(out, unit)
        except Missing as error:
            failed = True
            print(f"| bcf_{unit} |" + " |" * (6 + len(slack_columns)) + f" FAIL: {error} |")
            continue
        slacks = [f"{row['slacks'][(corner, check)]:+.1f}" for corner in CORNERS for check in CHECKS]
        result = "pass" if not misses else "FAIL: " + ", ".join(misses)
        failed = failed or bool(misses)
        print(f"| bcf_{unit} | {row['cells']:,} | {row['macros']:,} | {row['die']:,.0f} | {row['nets']:,} | "
              f"{row['unrouted']} | {row['drc']} | " + " | ".join(slacks) + f" | {result} |")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
