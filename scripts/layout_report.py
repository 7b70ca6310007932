#!/usr/bin/env python3
"""Figures of unit layout runs, or of unit synthesis with --synth."""
import glob
import json
import re
import sys

CHECKS = [(corner, check) for corner in ("WC", "BC") for check in ("setup", "hold")]


def fail(message):
    sys.exit(f"layout_report: {message}")


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        fail(f"missing {path}")


def find(pattern, text, where):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"no '{pattern}' in {where}")
    return match.group(1)


def metric(path, key):
    value = json.loads(read(path)).get(key)
    if not isinstance(value, (int, float)):
        fail(f"no number for {key} in {path}")
    return value


def run_cost(logs):
    seconds, peak = 0, 0
    for path in sorted(glob.glob(f"{logs}/*.log")):
        for line in read(path).splitlines():
            if "Elapsed time" not in line:
                continue
            row = re.search(r"Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[.*Peak memory: (\d+)KB", line)
            if not row:
                fail(f"unparsed run time in {path}: {line}")
            hours, minutes, secs, memory = (int(x or 0) for x in row.groups())
            seconds += hours * 3600 + minutes * 60 + secs
            peak = max(peak, memory)
    if not seconds:
        fail(f"no run times in {logs}")
    return f"{seconds / 60:.0f} min", f"{peak / 2**20:.1f} GB"


synth_only = sys.argv[1:2] == ["--synth"]
arguments = sys.argv[2:] if synth_only else sys.argv[1:]
if len(arguments) < 2:
    fail("usage: layout_report.py [--synth] WORK RUN...")
work, runs = arguments[0], arguments[1:]

header = ["run", "parameters", "synth cells", "synth um2"]
if not synth_only:
    header += ["cells", "um2", "util %"] + [f"{c} {k}" for c, k in CHECKS] + ["DRC", "time", "peak"]
print(" | ".join(header))
missed = []
for run in runs:
    variables = read(f"{work}/{run}.vars")
    nickname = find(r"^DESIGN_NICKNAME: (\S+)$", variables, f"{run}.vars")
    parameters = find(r"^VERILOG_TOP_PARAMS:(.*)$", variables, f"{run}.vars").strip() or "full size"
    reports = f"{work}/reports/asap7/{nickname}/base"
    logs = f"{work}/logs/asap7/{nickname}/base"
    stat = read(f"{reports}/synth_stat.txt")
    synth_area = float(find(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", stat, "synth_stat.txt"))
    row = [nickname, parameters, find(r"^\s*(\d+)\s+[\d.E+]+\s+cells\s*$", stat, "synth_stat.txt"),
           f"{synth_area:.0f}"]
    if not synth_only:
        final = f"{logs}/6_report.json"
        row += [str(metric(final, "finish__design__instance__count__stdcell")),
                f"{metric(final, 'finish__design__instance__area'):.0f}",
                f"{100 * metric(final, 'finish__design__instance__utilization'):.1f}"]
        corners = read(f"{reports}/6_corner_slack.rpt")
        for corner, check in CHECKS:
            slack = float(find(rf"^{corner} {check} (-?\d+(?:\.\d+)?)$", corners, "6_corner_slack.rpt"))
            row.append(f"{slack:.1f}")
            if slack < 0:
                missed.append(f"{nickname} {corner} {check}")
        drc = metric(f"{logs}/5_2_route.json", "detailedroute__route__drc_errors")
        row.append(str(drc))
        if drc:
            missed.append(f"{nickname} DRC")
        if find(r"^routed (\d)$", corners, "6_corner_slack.rpt") != "1":
            missed.append(f"{nickname} unrouted nets")
        row += run_cost(logs)
    print(" | ".join(row))

if missed:
    fail("targets missed: " + ", ".join(missed))
