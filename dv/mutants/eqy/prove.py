#!/usr/bin/env python3
"""Equivalence proofs of the mutants that no test can kill."""

import pathlib
import re
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import mutants  # noqa: E402


def file_list(tree):
    entries = []
    for entry in (ROOT / "rtl" / "mnf_top.f").read_text().split():
        if entry.startswith("+incdir+"):
            entries.append("+incdir+" + str(tree / entry[len("+incdir+"):]))
        else:
            entries.append(str(tree / entry))
    entries.append(str(ROOT / "syn" / "macro_stubs.v"))
    return "\n".join(entries) + "\n"


def prove(row):
    work = ROOT / "build" / "mutants" / "eqy" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # Gold reads rtl/ in place, gate a copy holding the mutated line
    shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
    if mutants.apply_row(row, work / "gate", schema=False) != "applied":
        return "line not found", 0.0
    (work / "gold.f").write_text(file_list(ROOT))
    (work / "gate.f").write_text(file_list(work / "gate"))
    if (HERE / f"{row['id']}.ys").exists():
        return equiv(row, work)
    shutil.copy2(HERE / f"{row['id']}.eqy", work / "proof.eqy")

    start = time.time()
    with (work / "eqy.log").open("w") as log:
        result = subprocess.run(["eqy", "-j", "2", "-d", "run", "proof.eqy"], cwd=work,
                                stdout=log, stderr=subprocess.STDOUT)
    seconds = time.time() - start

    # eqy leaves an empty file named after its verdict. Anything but a clean
    # PASS counts as a failure, a crash or an unfinished partition included.
    log = (work / "eqy.log").read_text(errors="replace")
    if result.returncode == 0 and (work / "run" / "PASS").exists() and "DONE (PASS, rc=0)" in log:
        return "PASS", seconds
    for verdict in ("FAIL", "UNKNOWN", "ERROR"):
        if (work / "run" / verdict).exists():
            return verdict, seconds
    return "ERROR", seconds


def equiv(row, work):
    """A row whose module is too large for eqy's partitions runs Yosys's
    equiv passes instead. Only a clean exit whose last status proves every
    $equiv cell counts."""
    shutil.copy2(HERE / f"{row['id']}.ys", work / "proof.ys")
    start = time.time()
    result = subprocess.run(["yosys", "-q", "-l", "equiv.log", "proof.ys"], cwd=work,
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    log = (work / "equiv.log").read_text(errors="replace")
    status = log[log.rfind("Executing EQUIV_STATUS pass"):] if "Executing EQUIV_STATUS pass" in log else ""
    if result.returncode == 0 and re.search(r" 0 are unproven\.\n\s*Equivalence successfully proven!", status):
        return "PASS", seconds
    return ("FAIL" if "unproven $equiv cells in 'equiv_status -assert'" in log else "ERROR"), seconds


def main():
    wanted = sys.argv[1:] or sorted({path.stem for path in HERE.glob("M*.eqy")} |
                                    {path.stem for path in HERE.glob("M*.ys")})
    rows = {row["id"]: row for row in mutants.read_table()}
    failed = 0
    for name in wanted:
        if name not in rows:
            verdict, seconds = "no row", 0.0
        else:
            verdict, seconds = prove(rows[name])
        print(f"{name:4} {verdict:8} {seconds:6.1f} s")
        failed += verdict != "PASS"
    print(f"mutants-eqy: {len(wanted) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
