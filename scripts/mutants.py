#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies).

draw: picks lines with shuf from a unit's RTL and appends rows to the table.
run:  applies each row of the enabled units to a copy of the tree, builds the
      top-level testbench on the copy and runs the row's test; the test must
      fail (a failing check or the cycle watchdog) for the mutant to count as
      killed.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.list"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]

UNIT_DIRS = {
    "q": ["rtl/q"],
    "sched": ["rtl/sched"],
    "chan": ["rtl/seq", "rtl/if"],
    "buf": ["rtl/buf"],
    "enc": ["rtl/enc"],
    "xor": ["rtl/xor"],
    "bf": ["rtl/bf"],
    "rr": ["rtl/rr"],
    "ms": ["rtl/ms"],
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" <= ", None),
    ("+ 1'b1", "- 1'b1"),
    ("- 1'b1", "+ 1'b1"),
    (" < ", " <= "),
    (" > ", " >= "),
    (">= ", "> "),
    ("1'b1;", "1'b0;"),
    ("1'b0;", "1'b1;"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("if (!", "if ("),
    ("if (", "if (!"),
]

CONTROL_HINTS = re.compile(r"\b(if|case)\b|_valid|_ready|state|_cnt|count|busy|pending|grant")


def candidate_lines(unit):
    out = []
    for folder in UNIT_DIRS[unit]:
        for path in sorted((ROOT / folder).glob("*.v")):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                stripped = text.strip()
                if not stripped or stripped.startswith("//") or stripped.startswith("`"):
                    continue
                # Loop headers give equivalent faults (passes past a vector's end)
                if re.match(r"^(input|output|wire|reg|localparam|parameter|module|end|begin|for |\.)", stripped):
                    continue
                if mutate(text) is None:
                    continue
                kind = "control" if CONTROL_HINTS.search(text) else "data"
                out.append((str(path.relative_to(ROOT)), number, kind, text))
    return out


def mutate(text):
    for old, new in OPERATORS:
        if old == " <= " and " <= " in text:
            # Non-blocking assignment of a single-bit value: invert it
            match = re.search(r"<= (1'b[01]);", text)
            if match:
                flipped = "1'b0" if match.group(1) == "1'b1" else "1'b1"
                return text.replace(match.group(0), "<= %s;" % flipped, 1)
            continue
        if new is not None and old in text:
            return text.replace(old, new, 1)
    return None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the tree, never to the product\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def shuf(items, count, seed):
    """Draw with shuf, seeded by a fixed byte stream so the draw is repeatable."""
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = f"<(yes {seed})"
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source={source}"],
        input=text, capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def cmd_draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidate_lines(args.unit) if (c[0], str(c[1])) not in taken]
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    want_control = (args.count + 1) // 2
    picked = shuf(control, min(want_control, len(control)), f"{args.unit}-control")
    picked += shuf(data, min(args.count - len(picked), len(data)), f"{args.unit}-data")
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    for path, number, kind, text in picked:
        rows.append({
            "id": "M%02d" % next_id, "unit": args.unit, "file": path, "line": str(number),
            "kind": kind, "old": text.strip(), "new": mutate(text).strip(),
            "test": args.test, "note": "",
        })
        next_id += 1
    write_table(rows)
    print(f"mutants: drew {len(picked)} rows for {args.unit}")
    return 0


def apply_row(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(hits) != 1:
            return False
        index = hits[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run_row(row, args, work):
    tree = work / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for item in ["rtl", "dv", "Makefile", "scripts"]:
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, tree / item, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy2(src, tree / item)
    if not apply_row(row, tree):
        print(f"{row['id']} GONE: line no longer in {row['file']}")
        return "broken"
    name, _, seed = row["test"].partition(":")
    if name.startswith("tb_"):
        # Unit testbench: its make rule builds and runs it in one step
        binary = tree / "build" / "unit" / name / ("V" + name)
        build = subprocess.run(["make", "-C", str(tree), f"unit-build-{name}", f"JOBS={args.jobs}"],
                               capture_output=True, text=True)
        command = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+1"]
    else:
        build = subprocess.run(["make", "-C", str(tree), "build/tb_top/Vtb_top", f"JOBS={args.jobs}"],
                               capture_output=True, text=True)
        command = [str(tree / "build/tb_top/Vtb_top"), f"+test={name}", f"+seed={seed or 1}",
                   "+verilator+rand+reset+2", f"+verilator+seed+{seed or 1}"]
    if build.returncode != 0:
        print(f"{row['id']} NO BUILD")
        return "broken"
    try:
        run = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill
        print(f"{row['id']} TIMEOUT, counted as survived")
        shutil.rmtree(tree)
        return "survived"
    if run.returncode != 0:
        print(f"{row['id']} KILLED by {row['test']}")
        outcome = "killed"
    else:
        print(f"{row['id']} SURVIVED {row['file']}:{row['line']}")
        outcome = "survived"
    shutil.rmtree(tree)
    return outcome


def cmd_run(args):
    enabled = set()
    if ENABLED.exists():
        enabled = {l.strip() for l in ENABLED.read_text().splitlines() if l.strip() and not l.startswith("#")}
    rows = [r for r in read_table() if r["unit"] in enabled and not r["note"].startswith("waived")]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if not rows:
        print("mutants: no enabled rows")
        return 1
    work = ROOT / "build" / "mutants"
    # Several mutant trees build side by side, each with a share of the jobs
    workers = max(1, min(len(rows), args.jobs // 2))
    args.jobs = max(1, args.jobs // workers)
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, args, work), rows))
    killed = outcomes.count("killed")
    survived = outcomes.count("survived")
    broken = outcomes.count("broken")
    print(f"mutants: {killed} killed, {survived} survived, {broken} not built or gone")
    return 0 if survived == 0 and broken == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--unit", required=True, choices=sorted(UNIT_DIRS))
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--test", required=True)
    run = sub.add_parser("run")
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--timeout", type=int, default=900)
    run.add_argument("--only", nargs="*")
    args = parser.parse_args()
    return cmd_draw(args) if args.cmd == "draw" else cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
