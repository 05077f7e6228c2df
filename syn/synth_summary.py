#!/usr/bin/env python3
"""Per-unit cells, area and worst setup slack from the synthesis reports."""
import re
import sys

folder = sys.argv[1]
top = sys.argv[2] if len(sys.argv) > 2 else "bv_vpu"
INSTANCES = {
    "u_dispatch": "bv_dispatch", "u_sched": "bv_sched", "u_lane_seq": "bv_lane_seq",
    "g_lane": "bv_lane", "u_perm": "bv_perm", "u_load": "bv_load", "u_store": "bv_store",
    "u_tlb": "bv_tlb", "u_axi": "bv_axi",
}

cells = {}
module = None
for line in open(f"{folder}/cells.rpt"):
    header = re.match(r"=== (.+) ===", line)
    if header:
        name = header.group(1)
        module = None if " " in name else re.sub(r"__[0-9a-f]+$", "", name)
        continue
    count = re.match(r"\s+(\d+)\s+([\d.]+) cells$", line)
    if count and module:
        total = cells.setdefault(module, [0, 0.0, 0])
        total[0] += int(count.group(1))
        total[1] += float(count.group(2))
        total[2] += 1

worst = {}
for line in open(f"{folder}/endpoints.rpt"):
    match = re.match(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)", line)
    if not match:
        continue
    end, slack, start = match.group(1), float(match.group(2)), match.group(3)
    parts = [part.split("[")[0] for part in re.split(r"[/.]", end)]
    if parts[0] == "u_mem" and len(parts) > 1:
        parts = parts[1:]
    unit = INSTANCES.get(parts[0], top) if top == "bv_vpu" else top
    if unit not in worst or slack < worst[unit][0]:
        worst[unit] = (slack, start, end)

print(f"{'unit':12s} {'copies':>6s} {'cells':>9s} {'area um2':>10s} {'worst slack ps':>15s}  path")
for unit in sorted(cells, key=lambda name: -cells[name][0]):
    count, area, copies = cells[unit]
    slack, start, end = worst.get(unit, (None, "", ""))
    slack_text = f"{slack:15.0f}" if slack is not None else f"{'not listed':>15s}"
    print(f"{unit:12s} {copies:6d} {count:9d} {area:10.0f} {slack_text}  {start} -> {end}")

# Paths from the reset port
reset = None
for line in open(f"{folder}/reset_paths.rpt"):
    match = re.match(r"Endpoint (\S+), slack (-?[\d.]+)", line)
    if match and (reset is None or float(match.group(2)) < reset[0]):
        reset = (float(match.group(2)), match.group(1))
print("worst path from rst: " + (f"{reset[0]:.0f} ps to {reset[1]}" if reset else "none timed"))
over = [unit for unit in cells if cells[unit][0] / max(cells[unit][2], 1) > 40000]
print("units above 40,000 cells per copy: " + (", ".join(sorted(over)) if over else "none"))
