#!/usr/bin/env python3
"""Sign-off figures of one laid-out unit; fails on a miss or a missing report."""
import json
import re
import sys

folder, unit = sys.argv[1], sys.argv[2]
reports = f"{folder}/reports/asap7/{unit}/base"
logs = f"{folder}/logs/asap7/{unit}/base"
failures = []


def read(path):
    try:
        return open(path).read()
    except OSError:
        failures.append(f"missing {path}")
        return ""


# Timing and wiring, from the final report's hook
slack = {}
unrouted = None
final_drc = None
for line in read(f"{reports}/6_signoff.rpt").splitlines():
    fields = line.split()
    if fields[:1] == ["slack"] and len(fields) == 4:
        slack[(fields[1], fields[2])] = None if fields[3] == "none" else float(fields[3])
    elif fields[:1] == ["unrouted"] and len(fields) == 2:
        unrouted = int(fields[1])
    elif fields[:1] == ["drc"] and len(fields) == 2:
        final_drc = int(fields[1])
    elif fields:
        failures.append(f"unparsed line in 6_signoff.rpt: {line}")

for corner in ("WC", "BC"):
    for kind in ("setup", "hold"):
        if (corner, kind) not in slack:
            failures.append(f"no {kind} slack at corner {corner}")
        elif slack[(corner, kind)] is None:
            failures.append(f"no constrained {kind} path at corner {corner}")
        elif slack[(corner, kind)] < 0:
            failures.append(f"{kind} slack {slack[(corner, kind)]:.1f} ps at corner {corner}")
if final_drc is None:
    failures.append("no DRC check of the final layout")
elif final_drc:
    failures.append(f"{final_drc} DRC violations in the final layout")
if unrouted is None:
    failures.append("no count of unrouted nets")
elif unrouted:
    failures.append(f"{unrouted} signal nets without wires")

# Router
route_text = read(f"{logs}/5_2_route.json")
drc = None
routed = None
if route_text:
    metrics = json.loads(route_text)
    drc = metrics.get("detailedroute__route__drc_errors")
    routed = metrics.get("detailedroute__route__net")
    if drc is None:
        failures.append("no DRC count in 5_2_route.json")
    elif drc:
        failures.append(f"{drc} router DRC violations")

# Size
cells = area = None
finish_text = read(f"{logs}/6_report.json")
if finish_text:
    metrics = json.loads(finish_text)
    cells = metrics.get("finish__design__instance__count__stdcell")
    area = metrics.get("finish__design__instance__area")
    core = metrics.get("finish__design__core__area")
    utilization = metrics.get("finish__design__instance__utilization")


def text(value, form):
    return "none" if value is None else format(value, form)


print(f"{unit}: {text(cells, 'd')} cells, {text(area, '.0f')} um2 placed"
      f" ({text(utilization, '.2f') if finish_text else 'none'} of the core), "
      f"{text(routed, 'd')} nets routed, {text(unrouted, 'd')} unrouted, {text(drc, 'd')} router and"
      f" {text(final_drc, 'd')} final DRC violations")
for corner in ("WC", "BC"):
    print(f"  {corner}: setup slack {text(slack.get((corner, 'setup')), '.1f')} ps,"
          f" hold slack {text(slack.get((corner, 'hold')), '.1f')} ps")
    ports = [slack.get((corner, f"{kind}-{side}")) for kind in ("setup", "hold") for side in ("inputs", "outputs")]
    print(f"      ports: setup from inputs {text(ports[0], '.1f')} ps, to outputs {text(ports[1], '.1f')} ps,"
          f" hold from inputs {text(ports[2], '.1f')} ps, to outputs {text(ports[3], '.1f')} ps")
for failure in failures:
    print(f"FAIL {unit}: {failure}")
sys.exit(1 if failures else 0)
