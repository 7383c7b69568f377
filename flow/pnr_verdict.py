#!/usr/bin/env python3
# Verdict of a finished OpenROAD flow scripts run: reads its worst setup and hold slack, the
# detailed router's DRC count, the unrouted nets and the cell counts, prints them, and passes
# only if every figure was read, no slack is negative and the DRC and unrouted counts are zero.
import argparse
import glob
import json
import math
import os
import re
import shutil
import subprocess
import sys
import tempfile

# Where the flow leaves each figure, in WORK_HOME/{logs,reports,results}/PLATFORM/DESIGN/VARIANT:
# - setup and hold: finish__timing__setup__ws and finish__timing__hold__ws in logs/6_report.json,
#   written by report_metrics after extraction. OpenSTA's worst_slack takes the worst over every
#   corner of CORNERS, so each figure covers WC and BC alike; the corner printed is that of the
#   worst path in 6_finish.rpt ("report_checks -path_delay max" / "min"), whose slack must
#   agree with the metric.
# - DRC: detailedroute__route__drc_errors in logs/5_*.json, the router's count after its last
#   iteration (the per-iteration counts carry an __iter suffix and are not read).
# - unrouted nets: the flow gives no count (detail_route.tcl only stops on design_is_routed), so
#   openroad counts them in results/6_final.odb: signal nets with two or more terminals and no
#   wire; power, ground and other special nets are left out.
# - cells: the top module's cell count in reports/synth_stat.txt, Yosys's stat after synthesis,
#   and finish__design__instance__count__stdcell in logs/6_report.json, the laid-out standard
#   cells with taps and buffers and without fill cells.
SETUP_KEY = "finish__timing__setup__ws"
HOLD_KEY = "finish__timing__hold__ws"
DRC_KEY = "detailedroute__route__drc_errors"
CELLS_KEY = "finish__design__instance__count__stdcell"
# OpenSTA reports a slack of about 1e30 when no constrained path exists.
NO_PATH_SLACK = 1e29

COUNT_NETS_TCL = """read_db {%s}
set block [ord::get_db_block]
set checked 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial]} continue
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr checked
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts "pnr_verdict unrouted $unrouted checked $checked"
"""


class Missing(Exception):
    """A figure that could not be found or parsed."""


def metric(log_dir, pattern, key):
    """The value of key in the stage metrics files matching pattern; within one file a later
    entry replaces an earlier one (as the flow's own metrics merge does), across files they must
    agree."""
    values = {}
    for path in sorted(glob.glob(os.path.join(log_dir, pattern))):
        try:
            with open(path) as handle:
                pairs = json.load(handle, object_pairs_hook=lambda items: items)
        except (OSError, ValueError) as error:
            raise Missing("%s unreadable (%s)" % (path, error))
        found = [value for name, value in pairs if name == key]
        if found:
            values[path] = found[-1]
    if not values:
        raise Missing("no %s in %s" % (key, os.path.join(log_dir, pattern)))
    if len(set(map(repr, values.values()))) > 1:
        raise Missing("%s differs between %s" % (key, ", ".join(values)))
    value = next(iter(values.values()))
    if isinstance(value, bool) or not isinstance(value, (int, float)) or not math.isfinite(value):
        raise Missing("%s is %r, not a number" % (key, value))
    return value


def worst_path(report, section):
    """Corner and slack of the worst path in one section of the finish report (one path per
    path group)."""
    try:
        with open(report) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise Missing("%s unreadable (%s)" % (report, error))
    title = "finish report_checks -path_delay %s" % section
    if title not in lines:
        raise Missing("no '%s' section in %s" % (title, report))
    paths = []
    corner = None
    for line in lines[lines.index(title) + 1 :]:
        if line.startswith("====="):
            break
        match = re.match(r"Corner: (\S+)$", line)
        if match:
            corner = match.group(1)
        match = re.match(r"\s*(-?\d+(?:\.\d+)?)\s+slack \((?:MET|VIOLATED)\)", line)
        if match:
            if corner is None:
                raise Missing("no corner on a %s path in %s" % (section, report))
            paths.append((float(match.group(1)), corner))
            corner = None
    if not paths:
        raise Missing("no %s path with a slack in %s" % (section, report))
    path_slack, corner = min(paths)
    return corner, path_slack


def slack(log_dir, report, key, section):
    value = metric(log_dir, "6_*.json", key)
    if abs(value) >= NO_PATH_SLACK:
        raise Missing("%s is %g: no constrained path" % (key, value))
    corner, path_slack = worst_path(report, section)
    # The report rounds to 0.01 ps.
    if abs(path_slack - value) > 0.01:
        raise Missing("%s %g disagrees with the worst %s path in %s (%g)"
                      % (key, value, section, report, path_slack))
    return corner, value


def unrouted_nets(result_dir, openroad):
    odb = os.path.join(result_dir, "6_final.odb")
    if not os.path.isfile(odb):
        raise Missing("no %s" % odb)
    if not openroad:
        raise Missing("no openroad to count unrouted nets with")
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as script:
        script.write(COUNT_NETS_TCL % odb)
    try:
        run = subprocess.run(
            [openroad, "-no_init", "-no_splash", "-exit", script.name],
            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, universal_newlines=True,
        )
    except OSError as error:
        raise Missing("openroad %s does not run (%s)" % (openroad, error))
    finally:
        os.unlink(script.name)
    match = re.search(r"^pnr_verdict unrouted (\d+) checked (\d+)$", run.stdout, re.M)
    if run.returncode != 0 or not match:
        raise Missing("openroad could not count the nets of %s:\n%s" % (odb, run.stdout[-2000:]))
    if int(match.group(2)) == 0:
        raise Missing("no signal net in %s" % odb)
    return int(match.group(1)), int(match.group(2))


def synth_cells(report_dir, design):
    path = os.path.join(report_dir, "synth_stat.txt")
    try:
        with open(path) as handle:
            text = handle.read()
    except OSError as error:
        raise Missing("%s unreadable (%s)" % (path, error))
    top = text.find("=== %s ===" % design)
    match = re.compile(r"^\s+(\d+)\s+[-+0-9.eE]+\s+cells$", re.M).search(text, max(top, 0))
    if top < 0 or not match:
        raise Missing("no cell count of %s in %s" % (design, path))
    return int(match.group(1))


def default_openroad():
    if os.environ.get("OPENROAD_EXE"):
        return os.environ["OPENROAD_EXE"]
    if shutil.which("openroad"):
        return shutil.which("openroad")
    # Where the flow scripts install their own build, as their Makefile looks for it.
    flow_home = os.environ.get("FLOW_HOME", ".")
    bundled = os.path.join(flow_home, "../tools/install/OpenROAD/bin/openroad")
    return os.path.normpath(bundled) if os.access(bundled, os.X_OK) else None


def main():
    parser = argparse.ArgumentParser(description="Verdict of a finished OpenROAD flow scripts run.")
    parser.add_argument("name", help="target name printed with the verdict, e.g. pnr-norm")
    parser.add_argument("work_home", help="the run's WORK_HOME")
    parser.add_argument("design", help="DESIGN_NICKNAME of the run")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--openroad", default=default_openroad())
    args = parser.parse_args()
    where = os.path.join(args.platform, args.design, args.variant)
    log_dir = os.path.join(args.work_home, "logs", where)
    report_dir = os.path.join(args.work_home, "reports", where)
    result_dir = os.path.join(args.work_home, "results", where)
    report = os.path.join(report_dir, "6_finish.rpt")

    figures = []
    failures = []

    def read(label, reader):
        try:
            return reader()
        except Missing as error:
            figures.append("%s ?" % label)
            failures.append(str(error))
            return None

    setup = read("setup", lambda: slack(log_dir, report, SETUP_KEY, "max"))
    if setup:
        figures.append("setup %s %+.1f ps" % setup)
        if setup[1] < 0:
            failures.append("negative setup slack")
    hold = read("hold", lambda: slack(log_dir, report, HOLD_KEY, "min"))
    if hold:
        figures.append("hold %s %+.1f ps" % hold)
        if hold[1] < 0:
            failures.append("negative hold slack")
    drc = read("DRC", lambda: metric(log_dir, "5_*.json", DRC_KEY))
    if drc is not None:
        figures.append("DRC %g" % drc)
        if drc != 0:
            failures.append("router DRC violations: %g" % drc)
    nets = read("unrouted nets", lambda: unrouted_nets(result_dir, args.openroad))
    if nets:
        figures.append("unrouted nets %d of %d" % nets)
        if nets[0] != 0:
            failures.append("unrouted nets: %d" % nets[0])
    cells = read("cells", lambda: synth_cells(report_dir, args.design))
    if cells is not None:
        figures.append("cells %d synthesized" % cells)
    placed = read("laid out", lambda: metric(log_dir, "6_*.json", CELLS_KEY))
    if placed is not None:
        figures.append("%d laid out" % placed)

    print("%s: %s" % (args.name, ", ".join(figures)))
    if failures:
        for failure in failures:
            print("  %s" % failure)
        print("FAIL %s (reports in %s, logs in %s)" % (args.name, report_dir, log_dir))
        return 1
    print("PASS %s (reports in %s)" % (args.name, report_dir))
    return 0


if __name__ == "__main__":
    sys.exit(main())
