#!/usr/bin/env python3
"""Sign-off of one ORFS layout: slack per corner, DRC, antennas, routing, area and power."""

import json
import os
import subprocess
import sys

# Checks run after syn/pnr_corners.tcl has loaded the design and printed its
# slack lines. The corner script takes the first path that
# find_timing_paths returns, which is the worst of one path group only, so
# every endpoint at negative slack is counted here across all groups.
CHECKS_TCL = """
source {corners}

foreach corner {{WC BC}} {{
  foreach {{check min_max}} {{setup max hold min}} {{
    set paths [find_timing_paths -corner $corner -path_delay $min_max -sort_by_slack \\
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]
    set count 0
    set worst none
    foreach path $paths {{
      set slack [get_property $path slack]
      if {{$slack < 0}} {{
        incr count
        if {{$worst == "none" || $slack < $worst}} {{
          set worst $slack
        }}
      }}
    }}
    puts "negative $corner $check $count $worst"
  }}
}}

# Signal nets with two or more pins and no wire
set block [[[ord::get_db] getChip] getBlock]
set unrouted 0
foreach net [$block getNets] {{
  if {{[$net isSpecial] || [$net getSigType] in {{POWER GROUND}}}} {{
    continue
  }}
  if {{[llength [$net getITerms]] + [llength [$net getBTerms]] < 2}} {{
    continue
  }}
  if {{[$net getWire] == "NULL"}} {{
    incr unrouted
  }}
}}
puts "unrouted $unrouted"
puts "routed [design_is_routed]"
"""


def metrics(log_dir, name):
    path = os.path.join(log_dir, name)
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return json.load(handle)


def number(text):
    try:
        return float(text)
    except ValueError:
        return None


def layout_checks(work, block, base, odb_name):
    """Run the corner script and the checks above on the final database."""
    results = os.path.join(work, "results", "asap7", block, "base")
    odb = os.path.join(results, odb_name)
    if not os.path.exists(odb):
        return {}, "no %s" % odb_name
    stem = os.path.splitext(odb_name)[0]
    env = dict(os.environ,
               MNF_PLATFORM_DIR=os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7"),
               MNF_ODB=odb,
               MNF_SDC=os.path.join(results, stem + ".sdc"),
               MNF_SPEF=os.path.join(results, stem + ".spef"))
    corners = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "syn", "pnr_corners.tcl")
    script = os.path.join(base, "pnr_checks.tcl")
    with open(script, "w") as handle:
        handle.write(CHECKS_TCL.format(corners=os.path.abspath(corners)))
    run = subprocess.run(["openroad", "-no_init", "-exit", script], env=env,
                         capture_output=True, text=True)
    with open(os.path.join(base, "corners.log"), "w") as handle:
        handle.write(run.stdout + run.stderr)

    found = {}
    for line in run.stdout.splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "slack" and words[3] != "none":
            found[("slack", words[1], words[2])] = float(words[3])
        elif len(words) == 5 and words[0] == "negative":
            found[("negative", words[1], words[2])] = (int(words[3]), number(words[4]))
        elif len(words) == 2 and words[0] in ("unrouted", "routed"):
            found[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "parasitics":
            found["parasitics"] = words[1]
    return found, "openroad exit %d" % run.returncode


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit("usage: pnr_report.py <work dir> <block> [odb, default 6_final.odb]")
    work, block = sys.argv[1], sys.argv[2]
    odb_name = sys.argv[3] if len(sys.argv) == 4 else "6_final.odb"
    logs = os.path.join(work, "logs", "asap7", block, "base")
    base = os.path.join(work, "reports", "asap7", block, "base")
    if not os.path.isdir(base):
        sys.exit("pnr_report: no reports in %s" % base)

    route = metrics(logs, "5_2_route.json")
    finish = metrics(logs, "6_report.json")
    found, how = layout_checks(work, block, base, odb_name)

    rows = []
    missing = []
    failed = []

    def add(section, value, unit="", bad=None):
        if value is None:
            missing.append(section)
            rows.append((section, "missing"))
            return
        text = ("%s %s" % (value, unit)).strip()
        if bad is not None and bad(value):
            failed.append(section)
            text += "  FAIL"
        rows.append((section, text))

    # Timing at both corners, then the flow's own figures
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            add("%s slack %s" % (check, corner), found.get(("slack", corner, check)), "ps",
                lambda slack: slack < 0)
            negative = found.get(("negative", corner, check))
            add("%s endpoints at negative slack %s" % (check, corner),
                None if negative is None else negative[0], "",
                lambda count: count != 0)
            if negative is not None and negative[1] is not None:
                rows.append(("%s worst negative slack %s" % (check, corner), "%.1f ps" % negative[1]))
    add("setup TNS, flow", finish.get("finish__timing__setup__tns"), "ps", lambda tns: tns < 0)
    add("hold TNS, flow", finish.get("finish__timing__hold__tns"), "ps", lambda tns: tns < 0)
    add("setup WNS, flow", finish.get("finish__timing__setup__ws"), "ps", lambda slack: slack < 0)
    add("hold WNS, flow", finish.get("finish__timing__hold__ws"), "ps", lambda slack: slack < 0)
    if found.get("parasitics") != "spef":
        failed.append("parasitics not extracted")

    # Routing
    drc = route.get("detailedroute__route__drc_errors")
    drc_report = os.path.join(base, "5_route_drc.rpt")
    if drc is None and os.path.exists(drc_report):
        with open(drc_report) as handle:
            drc = sum(1 for line in handle if line.lstrip().startswith("violation type"))
    add("DRC violations after detailed route", drc, "", lambda count: count != 0)
    add("nets with antenna violations", route.get("detailedroute__antenna__violating__nets"), "",
        lambda count: count != 0)
    add("pins with antenna violations", route.get("detailedroute__antenna__violating__pins"), "",
        lambda count: count != 0)
    add("unrouted signal nets", found.get("unrouted"), "", lambda count: count != 0)
    add("design_is_routed", found.get("routed"), "", lambda routed: routed != 1)

    # Size and power, not judged
    add("core area", finish.get("finish__design__core__area"), "um^2")
    utilization = finish.get("finish__design__instance__utilization")
    add("utilization", None if utilization is None else "%.1f" % (100 * utilization), "%")
    add("max slew violations", finish.get("finish__timing__drv__max_slew"))
    add("max capacitance violations", finish.get("finish__timing__drv__max_cap"))
    add("total power", finish.get("finish__power__total"), "W")
    if not os.path.exists(os.path.join(base, "6_finish.rpt")):
        missing.append("final report 6_finish.rpt")

    width = max(len(section) for section, _ in rows)
    print("layout of %s (%s, parasitics from %s)" % (block, how, found.get("parasitics", "none")))
    for section, value in rows:
        print("%-*s  %s" % (width, section, value))
    problems = []
    if missing:
        problems.append("missing: " + ", ".join(missing))
    if failed:
        problems.append("failed: " + ", ".join(failed))
    if problems:
        sys.exit("pnr_report: %s: %s" % (block, "; ".join(problems)))
    print("pnr_report: %s: clean" % block)


if __name__ == "__main__":
    main()
