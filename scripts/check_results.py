#!/usr/bin/env python3
"""Judge a testbench log against the known-failures list.

A run passes when its log has the closing count line and every failing test
is on the list. A missing count line is a failure, whatever the exit code.
"""

import pathlib
import re
import sys

KNOWN = pathlib.Path(__file__).resolve().parent.parent / "dv" / "tests" / "cases" / "known_failures.list"


def known_failures():
    names = set()
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def main():
    log_path, bench = sys.argv[1], sys.argv[2]
    text = pathlib.Path(log_path).read_text(errors="replace")
    known = known_failures()
    passed = re.findall(r"^\[\d+\] PASS (\S+)|^PASS (\S+)", text, re.M)
    failed = re.findall(r"^(?:\[\d+\] )?FAIL (\S+)", text, re.M)
    summary = re.search(r"^(\d+) passed, (\d+) failed", text, re.M)
    if not summary:
        print(f"{bench}: no closing count line, counted as failed")
        return 1
    if int(summary.group(1)) + int(summary.group(2)) == 0:
        print(f"{bench}: nothing was run, counted as failed")
        return 1
    unexpected = [name for name in failed if f"{bench}:{name}" not in known]
    for name in failed:
        tag = "KNOWN FAIL" if f"{bench}:{name}" in known else "FAIL"
        print(f"{tag} {bench}:{name}")
    print(f"{bench}: {summary.group(1)} passed, {summary.group(2)} failed, "
          f"{len(failed) - len(unexpected)} of them on the known-failures list")
    return 1 if unexpected or (int(summary.group(2)) and not failed) else 0


if __name__ == "__main__":
    sys.exit(main())
