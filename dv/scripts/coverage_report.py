"""Reads merged Verilator coverage, applies the exclusions and prints line, branch and cover point figures."""
import collections
import fnmatch
import os
import re
import sys

LIMIT = 90.0


def read_exclusions(path):
    lines, points = [], []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"coverage: {path} line {number} has no reason")
        kind, target, reason = fields
        if kind == "line":
            name, _, span = target.rpartition(":")
            first, _, last = span.partition("-")
            lines.append((name, int(first), int(last or first), reason))
        elif kind == "point":
            points.append((target, reason))
        else:
            sys.exit(f"coverage: {path} line {number}: unknown kind {kind}")
    return lines, points


def main():
    info, data, root, exclusions_path, left_out = sys.argv[1:6]
    line_exclusions, point_exclusions = read_exclusions(exclusions_path)

    # LINES AND BRANCHES
    lines, lines_hit = collections.Counter(), collections.Counter()
    branches, branches_hit = collections.Counter(), collections.Counter()
    copies = copies_hit = 0
    excluded_lines = 0
    current = None
    for text in open(info):
        text = text.strip()
        if text.startswith("SF:"):
            current = os.path.relpath(text[3:], root)
            continue
        if not current or not current.startswith("rtl/"):
            continue
        if text.startswith("DA:") or text.startswith("BRDA:"):
            fields = text.split(":", 1)[1].split(",")
            number = int(fields[0])
            if any(name == current and first <= number <= last for name, first, last, _ in line_exclusions):
                excluded_lines += 1
                continue
            if text.startswith("DA:"):
                lines[current] += 1
                lines_hit[current] += int(fields[1]) > 0
            elif fields[2] == "block":
                # The export lists a line of several module variants once a variant, as a
                # "block" branch. These are copies of a line, not outcomes of a decision.
                copies += 1
                copies_hit += fields[3] not in ("-", "0")
            else:
                branches[current] += 1
                branches_hit[current] += fields[3] not in ("-", "0")
    files = sorted(lines)
    if not files:
        sys.exit("coverage: no rtl/ file in the data")
    print(f"{'file':32s} {'lines':>14s} {'branches':>14s}")
    for name in files:
        print(f"{name:32s} {lines_hit[name]:6d}/{lines[name]:<6d} {branches_hit[name]:6d}/{branches[name]:<6d}")
    total_lines, total_lines_hit = sum(lines.values()), sum(lines_hit.values())
    total_branches, total_branches_hit = sum(branches.values()), sum(branches_hit.values())
    line_share = 100 * total_lines_hit / total_lines
    branch_share = 100 * total_branches_hit / max(total_branches, 1)

    # COVER POINTS
    counts = collections.Counter()
    pattern = re.compile(r"\x01t\x02covergroup.*\x01h\x02([^\x01']+)'\s+(\d+)")
    for text in open(data, encoding="latin-1"):
        match = pattern.search(text)
        if match:
            counts[match.group(1)] += int(match.group(2))
    if not counts:
        sys.exit("coverage: no cover point in the data")
    used = set()
    missed = []
    excluded_points = 0
    for name in sorted(counts):
        rule = next((target for target, _ in point_exclusions if fnmatch.fnmatchcase(name, target)), None)
        if rule:
            used.add(rule)
            excluded_points += 1
            if counts[name]:
                print(f"coverage: excluded point {name} was hit {counts[name]} times (rule {rule})")
        elif counts[name] == 0:
            missed.append(name)
    for target, _ in point_exclusions:
        if target not in used:
            print(f"coverage: exclusion {target} matches no cover point")
    for name in missed:
        print(f"coverage: cover point not hit: {name}")
    points = len(counts) - excluded_points

    print(f"coverage: lines {line_share:.1f}% ({total_lines_hit}/{total_lines}), "
          f"branches {branch_share:.1f}% ({total_branches_hit}/{total_branches}), "
          f"{excluded_lines} excluded line and branch points, limit {LIMIT:.0f}%")
    print(f"coverage: line copies of module variants {copies_hit}/{copies} hit, not counted as branches")
    print(f"coverage: cover points {points - len(missed)}/{points} hit, {excluded_points} excluded, "
          f"tests left out: {left_out}")
    failed = line_share < LIMIT or branch_share < LIMIT or missed
    print("coverage: FAIL" if failed else "coverage: pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
