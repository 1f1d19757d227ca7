#!/usr/bin/env python3
"""Summary of one ORFS layout: slack per corner, TNS, area, DRC, antennas, power."""

import json
import os
import subprocess
import sys


def metrics(log_dir, name):
    path = os.path.join(log_dir, name)
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return json.load(handle)


def corner_slacks(work, block, base):
    """Run syn/pnr_corners.tcl on the final database, return {(corner, check): slack}."""
    results = os.path.join(work, "results", "asap7", block, "base")
    odb = os.path.join(results, "6_final.odb")
    if not os.path.exists(odb):
        return {}, "no 6_final.odb"
    env = dict(os.environ,
               MNF_PLATFORM_DIR=os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7"),
               MNF_ODB=odb,
               MNF_SDC=os.path.join(results, "6_final.sdc"),
               MNF_SPEF=os.path.join(results, "6_final.spef"))
    tcl = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "syn", "pnr_corners.tcl")
    run = subprocess.run(["openroad", "-no_init", "-exit", tcl], env=env,
                         capture_output=True, text=True)
    with open(os.path.join(base, "corners.log"), "w") as handle:
        handle.write(run.stdout + run.stderr)
    slacks = {}
    for line in run.stdout.splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "slack" and words[3] != "none":
            slacks[(words[1], words[2])] = float(words[3])
        if len(words) == 2 and words[0] == "parasitics":
            slacks["parasitics"] = words[1]
    return slacks, "openroad exit %d" % run.returncode


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py <work dir> <block>")
    work, block = sys.argv[1], sys.argv[2]
    logs = os.path.join(work, "logs", "asap7", block, "base")
    base = os.path.join(work, "reports", "asap7", block, "base")
    if not os.path.isdir(base):
        sys.exit("pnr_report: no reports in %s" % base)

    route = metrics(logs, "5_2_route.json")
    finish = metrics(logs, "6_report.json")
    slacks, how = corner_slacks(work, block, base)

    rows = []
    missing = []

    def add(section, value, unit=""):
        if value is None:
            missing.append(section)
            rows.append((section, "missing"))
        else:
            rows.append((section, ("%s %s" % (value, unit)).strip()))

    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            add("%s slack %s" % (check, corner), slacks.get((corner, check)), "ps")
    add("setup TNS, all corners", finish.get("finish__timing__setup__tns"), "ps")
    add("hold TNS, all corners", finish.get("finish__timing__hold__tns"), "ps")
    add("core area", finish.get("finish__design__core__area"), "um^2")
    utilization = finish.get("finish__design__instance__utilization")
    add("utilization", None if utilization is None else "%.1f" % (100 * utilization), "%")
    drc = route.get("detailedroute__route__drc_errors")
    drc_report = os.path.join(base, "5_route_drc.rpt")
    if drc is None and os.path.exists(drc_report):
        with open(drc_report) as handle:
            drc = sum(1 for line in handle if line.lstrip().startswith("violation type"))
    add("DRC violations after detailed route", drc)
    add("nets with antenna violations", route.get("detailedroute__antenna__violating__nets"))
    add("total power", finish.get("finish__power__total"), "W")
    if not os.path.exists(os.path.join(base, "6_finish.rpt")):
        missing.append("final report 6_finish.rpt")

    width = max(len(section) for section, _ in rows)
    print("layout of %s (%s, parasitics from %s)" % (block, how, slacks.get("parasitics", "none")))
    for section, value in rows:
        print("%-*s  %s" % (width, section, value))
    if missing:
        sys.exit("pnr_report: missing: " + ", ".join(missing))


if __name__ == "__main__":
    main()
