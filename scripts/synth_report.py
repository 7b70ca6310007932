#!/usr/bin/env python3
"""Summarize make synth: slow-corner slack, worst endpoints by unit, cells, area."""
import collections
import glob
import re
import sys

work = sys.argv[1]


def need(path_glob):
    paths = sorted(glob.glob(path_glob))
    if not paths:
        sys.exit(f"synth_report: missing {path_glob}")
    return paths[0]


sta = open(need(f"{work}/sta.rpt")).read()
stat = open(need(f"{work}/reports/asap7/vt_tlb/base/synth_stat.txt")).read()

worst_slack = re.search(r"^worst slack\s+(?:max\s+)?(-?[\d.]+)", sta, re.M)
tns = re.search(r"^tns\s+(?:max\s+)?(-?[\d.]+)", sta, re.M)
cells = re.search(r"^\s*(\d+)\s+[\d.E+]+\s+cells\s*$", stat, re.M)
area = re.search(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", stat)
if not (worst_slack and tns and cells and area):
    sys.exit("synth_report: could not parse worst slack, tns, cell count or area")

if "== paths" not in sta or "== worst" not in sta:
    sys.exit("synth_report: sta.rpt lacks its path sections")
paths = sta.split("== paths", 1)[1].split("== worst", 1)[0]
worst = collections.OrderedDict()
for line in paths.splitlines():
    row = re.match(r"^(\S+).*\s(-?[\d.]+)\s+\((MET|VIOLATED)\)\s*$", line)
    if not row:
        continue
    endpoint = row.group(1)
    unit = endpoint.split(".")[0] if endpoint.startswith("u_") else "ports"
    slack = float(row.group(2))
    if unit not in worst or slack < worst[unit]:
        worst[unit] = slack
if not worst:
    sys.exit("synth_report: no endpoint rows in sta.rpt")

print(f"worst slack (ps, slow corner): {float(worst_slack.group(1)):.1f}")
print(f"total negative slack (ps): {float(tns.group(1)):.1f}")
print(f"cells: {int(cells.group(1))}")
print(f"area (um^2): {float(area.group(1)):.1f}")
print("worst endpoint slack by unit (ps):")
for unit, slack in sorted(worst.items(), key=lambda item: item[1]):
    print(f"  {unit:24s} {slack:10.1f}")
