#!/usr/bin/env python3
"""Draw one-line RTL mutants across the units into mutants.tsv (appends only)."""
import argparse
import csv
import pathlib
import random
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Unit of each RTL file, by module name prefix, and the test that owns it
UNITS = [
    ("bcf_ing_seg", "ing_seg", "test-ing_buf"),
    ("bcf_ing_buf", "ing_buf", "test-ing_buf"),
    ("bcf_voq_ctl", "voq_ctl", "test-voq_ctl"),
    ("bcf_ing_sched", "ing_sched", "test-ing_sched"),
    ("bcf_ing_pick", "ing_sched", "test-ing_sched"),
    ("bcf_ing_pack", "ing_sched", "test-ing_sched"),
    ("bcf_spray", "spray", "test-spray"),
    ("bcf_link", "link", "test-link"),
    ("bcf_ctl", "ctl", "test-ctl"),
    ("bcf_egr_reord", "egr_reord", "test-egr_reord"),
    ("bcf_egr_reasm", "egr_reasm", "test-egr_reasm"),
    ("bcf_egr_credit", "egr_credit", "test-egr_credit"),
    ("bcf_regs", "regs", "test-top"),
    ("bcf_top", "top", "test-top"),
]

# Fixed operator list: (pattern, replacement); the first that fits a line is not always taken
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!]) > (?!=)", " >= "),
    (r" >= ", " > "),
    (r"\+ 1'b1|\+ 1\b", "- 1"),
    (r"- 1'b1|- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&])&(?![&])", "|"),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|count|credit|balance|head|tail|free|full|empty|"
                     r"grant|ptr|pointer|seq|stop|last|first|up|xoff|skip|timeout|drop)\w*")


def unit_of(path):
    for prefix, unit, test in UNITS:
        if path.name.startswith(prefix):
            return unit, test
    return None, None


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("*/bcf_*.sv")):
        if path.parent.name == "common":
            continue
        unit, test = unit_of(path)
        if unit is None:
            continue
        in_assertions = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "`ifndef SYNTHESIS" in text:
                in_assertions = True
            if in_assertions:
                if "`endif" in text:
                    in_assertions = False
                continue
            code = text.split("//")[0]
            if not code.strip() or re.match(r"\s*(localparam|parameter|typedef|input|output|logic|import)", code):
                continue
            fits = [op for op in OPERATORS if re.search(op[0], code)]
            if fits:
                kind = "control" if CONTROL.search(code) else "datapath"
                rows.append((unit, test, kind, path.relative_to(ROOT).as_posix(), number, text, fits))
    return rows


def shuf(lines, seed):
    source = ROOT / "build/mutants/random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(seed).randbytes(1 << 16))
    out = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=30)
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="draw only this kind, to replace a row of that kind that left the table")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    # New ids follow the highest one ever used, so a dropped row's id is never reused
    last_id = max((int(row["id"][1:]) for row in existing), default=0)
    taken = {(row["file"], row["line"]) for row in existing} | {(row["file"], row["old"]) for row in existing}
    pool = [c for c in candidates() if (c[3], str(c[4])) not in taken and (c[3], c[5].strip()) not in taken]
    keys = [f"{i}" for i in range(len(pool))]
    order = [pool[int(k)] for k in shuf(keys, args.seed + len(existing))]

    chooser = random.Random(args.seed + len(existing))
    wanted = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    if args.kind:
        wanted = {"control": 0, "datapath": 0, args.kind: args.count}
    new_rows = []
    for unit, test, kind, file, number, text, fits in order:
        if wanted[kind] == 0:
            continue
        pattern, replacement = chooser.choice(fits)
        match = re.search(pattern, text.split("//")[0])
        mutated = text[:match.start()] + (replacement if pattern not in (r"!(?!=)", "~") else "") + text[match.end():]
        wanted[kind] -= 1
        new_rows.append({"id": f"m{last_id + len(new_rows) + 1:02d}", "unit": unit, "kind": kind,
                         "file": file, "line": number, "old": text.strip(), "new": mutated.strip(),
                         "test": test, "waiver": ""})
    with TABLE.open("a" if existing else "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        if not existing:
            writer.writeheader()
        writer.writerows(new_rows)
    print(f"{len(new_rows)} mutants added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
