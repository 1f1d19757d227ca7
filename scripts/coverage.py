#!/usr/bin/env python3
"""Merge Verilator coverage data and judge line, branch and cover-point coverage of rtl/."""

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
EXCLUDE = ROOT / "dv" / "coverage" / "exclude.tsv"
KNOWN = ROOT / "dv" / "tests" / "cases" / "known_failures.list"
TARGET = 90.0


def points(path):
    """Yield (fields, count) for every point of one coverage.dat. A line that
    is neither a comment nor a point stops the script."""
    for number, line in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            sys.exit(f"coverage: {path} line {number} is not a coverage point")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        yield fields, int(match.group(2))


def read_exclusions():
    rules = []
    if not EXCLUDE.exists():
        return rules
    for number, line in enumerate(EXCLUDE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) < 3 or not parts[2].strip():
            sys.exit(f"coverage: {EXCLUDE.name} line {number} has no reason")
        pattern, lines, reason = parts[0].strip(), parts[1].strip(), parts[2].strip()
        if lines == "*":
            span = None
        else:
            low, _, high = lines.partition("-")
            span = (int(low), int(high or low))
        rules.append({"pattern": pattern, "span": span, "reason": reason, "used": 0})
    return rules


def excluded(rules, file, line):
    for rule in rules:
        if fnmatch.fnmatch(file, rule["pattern"]) and (
                rule["span"] is None or rule["span"][0] <= line <= rule["span"][1]):
            rule["used"] += 1
            return True
    return False


def known_failures():
    names = set()
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def unit_of(file):
    parts = file.split("/")
    return parts[1] if len(parts) > 2 else "top"


def span_lines(fields):
    numbers = []
    for part in fields.get("S", fields["l"]).split(","):
        low, _, high = part.partition("-")
        numbers.extend(range(int(low), int(high or low) + 1))
    return numbers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+", help="coverage.dat files")
    parser.add_argument("--report", default=str(ROOT / "build" / "coverage" / "report.txt"))
    args = parser.parse_args()

    missing = [name for name in args.data if not pathlib.Path(name).exists()]
    if missing:
        print("coverage: missing data " + " ".join(missing))
        return 1

    # Merge over files and instances
    counts = collections.Counter()
    spans = {}
    covers = collections.Counter()
    for name in args.data:
        found = 0
        for fields, count in points(name):
            found += 1
            kind, file = fields.get("t", ""), fields.get("f", "")
            if kind == "user":
                covers[f"{fields.get('o', '')} ({file}:{fields['l']})"] += count
            elif kind in ("line", "branch") and file.startswith("rtl/"):
                key = (kind, file, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                counts[key] += count
                spans[key] = span_lines(fields)
        if not found:
            print(f"coverage: {name} holds no coverage points")
            return 1
    rules = read_exclusions()

    lines = collections.defaultdict(collections.Counter)
    branches = collections.defaultdict(dict)
    for key, count in counts.items():
        kind, file, line, column, comment = key
        unit = unit_of(file)
        for number in spans[key]:
            if not excluded(rules, file, number):
                lines[unit][(file, number)] += count
        if (kind == "branch" or comment != "block") and not excluded(rules, file, line):
            branches[unit][key] = count

    out = []
    total = {"lines": [0, 0], "branches": [0, 0]}
    out.append(f"{'unit':8} {'lines':>16} {'branches':>16}")
    for unit in sorted(set(lines) | set(branches)):
        figures = []
        for name, table in (("lines", lines[unit]), ("branches", branches[unit])):
            hit = sum(1 for count in table.values() if count > 0)
            total[name][0] += hit
            total[name][1] += len(table)
            share = 100.0 * hit / len(table) if table else 100.0
            figures.append(f"{hit:6}/{len(table):<6} {share:5.1f}%")
        out.append(f"{unit:8} {figures[0]:>16} {figures[1]:>16}")
    shares = {}
    for name, (hit, count) in total.items():
        shares[name] = 100.0 * hit / count if count else 0.0
    out.append(f"{'total':8} {total['lines'][0]:6}/{total['lines'][1]:<6} {shares['lines']:5.1f}% "
               f"{total['branches'][0]:6}/{total['branches'][1]:<6} {shares['branches']:5.1f}%")

    out.append("")
    out.append("cover points")
    for name in sorted(covers):
        out.append(f"  {'HIT ' if covers[name] else 'MISS'} {covers[name]:10} {name}")
    unused = [rule for rule in rules if not rule["used"]]
    for rule in unused:
        out.append(f"exclusion matched nothing: {rule['pattern']} {rule['span']}")

    # Uncovered lines, for the reader of the report
    out.append("")
    out.append("lines not covered")
    for unit in sorted(lines):
        for (file, number), count in sorted(lines[unit].items()):
            if count == 0:
                out.append(f"  {file}:{number}")

    report = pathlib.Path(args.report)
    report.parent.mkdir(parents=True, exist_ok=True)
    report.write_text("\n".join(out) + "\n")
    summary = out[:len(lines) + 2]
    print("\n".join(summary))

    known = known_failures()
    failures = []
    for name in ("lines", "branches"):
        if total[name][1] == 0:
            failures.append((f"coverage:{name}", "no points"))
        elif shares[name] < TARGET:
            failures.append((f"coverage:{name}", f"{shares[name]:.1f} % against {TARGET:.0f} %"))
    if not covers:
        failures.append(("coverage:cover", "no cover points in the data"))
    for name, count in covers.items():
        if count == 0:
            failures.append((f"coverage:{name.split()[0]}", "cover point not hit"))
    missed = 0
    for name, reason in failures:
        tag = "KNOWN FAIL" if name in known else "FAIL"
        missed += tag == "FAIL"
        print(f"{tag} {name}: {reason}")
    hit = sum(1 for count in covers.values() if count)
    print(f"coverage: {hit} of {len(covers)} cover points hit, report in {report}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
