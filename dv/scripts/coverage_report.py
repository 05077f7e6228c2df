"""Reads merged Verilator coverage, applies the exclusions and prints line, branch and cover point figures."""
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

LIMIT = 90.0
POINT = re.compile(r"\x01t\x02covergroup.*\x01h\x02([^\x01']+)'\s+(\d+)")


def function_span(root, name, function):
    header = re.compile(rf"^\s*function\b.*\b{re.escape(function)}\s*[;(]")
    first = None
    for number, text in enumerate(open(os.path.join(root, name)), 1):
        if first is None and header.search(text):
            first = number
        elif first is not None and re.match(r"\s*endfunction\b", text):
            return first, number
    return None


def line_target(root, path, number, kind, target):
    """Reads FILE:LINES[:OUTCOME]:TEXT[@VARIANTS], LINES being one line or FIRST-LAST, and
    checks that the first line holds TEXT."""
    fields = 4 if kind == "branch" else 3
    variants = None
    if kind == "branch" and "@" in target:
        target, listed = target.rsplit("@", 1)
        if not all(item.isdigit() for item in listed.split(",")):
            sys.exit(f"coverage: {path} line {number}: {listed} is no list of variant numbers")
        variants = {int(item) for item in listed.split(",")}
    parts = target.split(":", fields - 1)
    span = parts[1].split("-") if len(parts) == fields else []
    if not 1 <= len(span) <= 2 or not all(item.isdigit() for item in span):
        form = "FILE:LINES:OUTCOME:TEXT[@VARIANTS]" if kind == "branch" else "FILE:LINES:TEXT"
        sys.exit(f"coverage: {path} line {number}: {kind} takes {form}")
    name, line, last = parts[0], int(span[0]), int(span[-1])
    source = os.path.join(root, name)
    text = open(source).read().splitlines() if os.path.isfile(source) else []
    if not 1 <= line <= len(text) or parts[-1] not in text[line - 1]:
        sys.exit(f"coverage: {path} line {number}: line {line} of {name} does not hold {parts[-1]}")
    return name, line, last, parts[2] if kind == "branch" else None, variants


def read_exclusions(path, root):
    lines, points, marks = [], [], []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"coverage: {path} line {number} has no reason")
        kind, target, reason = fields
        if kind == "function":
            name, _, function = target.partition(":")
            span = function_span(root, name, function) if os.path.isfile(os.path.join(root, name)) else None
            if not span:
                sys.exit(f"coverage: {path} line {number}: no function {function} in {name}")
            lines.append((name, span[0], span[1], reason))
        elif kind in ("line", "branch", "parameter"):
            marks.append((kind, target) + line_target(root, path, number, kind, target))
        elif kind == "point":
            points.append((target, reason))
        else:
            sys.exit(f"coverage: {path} line {number}: unknown kind {kind}")
    return lines, points, marks


def marked(marks, current, number, outcome, variant, hit):
    """The line, branch or parameter exclusion that takes this point, if any."""
    for kind, target, name, first, last, wanted, variants in marks:
        if name != current or not first <= number <= last:
            continue
        if kind == "line":
            return target
        if outcome is None or outcome == "block":
            continue
        if kind == "parameter" and not hit:
            return target
        if kind == "branch" and outcome == wanted and (variants is None or variant in variants):
            return target
    return None


def read_coverage(info, data, root, line_exclusions, point_exclusions, marks=()):
    """Every counted point of rtl/ and of the cover groups, with its count, and the hits of
    each line, branch or parameter exclusion."""
    counts = collections.Counter()
    marked_hits = collections.defaultdict(list)
    copies = collections.Counter()
    excluded = 0
    current = None
    ordinal = collections.Counter()
    for text in open(info):
        text = text.strip()
        if text.startswith("SF:"):
            current = os.path.relpath(text[3:], root)
            continue
        if not current or not current.startswith("rtl/"):
            continue
        if not (text.startswith("DA:") or text.startswith("BRDA:")):
            continue
        fields = text.split(":", 1)[1].split(",")
        number = int(fields[0])
        if any(name == current and first <= number <= last for name, first, last, _ in line_exclusions):
            excluded += 1
            continue
        if text.startswith("DA:"):
            target = marked(marks, current, number, None, None, int(fields[1]))
            if target:
                excluded += 1
                marked_hits[target].append(int(fields[1]))
            else:
                counts[("line", current, number)] += int(fields[1])
            continue
        # A branch outcome is listed once a module variant, in the same order in every
        # export, so its place in the line tells the variants apart.
        ordinal[(current, number, fields[2])] += 1
        key = (current, number, fields[2], ordinal[(current, number, fields[2])])
        hit = 0 if fields[3] == "-" else int(fields[3])
        target = marked(marks, current, number, fields[2], key[3], hit)
        if target:
            if fields[2] != "block":
                excluded += 1
                marked_hits[target].append(hit)
            continue
        if fields[2] == "block":
            # The export lists a line of several module variants once a variant, as a
            # "block" branch. These are copies of a line, not outcomes of a decision.
            copies[("copy",) + key] += hit
        else:
            counts[("branch",) + key] += hit
    points = collections.Counter()
    for text in open(data, encoding="latin-1"):
        match = POINT.search(text)
        if match:
            points[match.group(1)] += int(match.group(2))
    for name, count in points.items():
        if not any(fnmatch.fnmatchcase(name, target) for target, _ in point_exclusions):
            counts[("point", name)] += count
    return counts, copies, points, excluded, marked_hits


def summary(info, data, root, exclusions_path, left_out):
    line_exclusions, point_exclusions, marks = read_exclusions(exclusions_path, root)
    counts, copies, points, excluded_lines, marked_hits = read_coverage(
        info, data, root, line_exclusions, point_exclusions, marks)

    # LINES AND BRANCHES
    lines, lines_hit = collections.Counter(), collections.Counter()
    branches, branches_hit = collections.Counter(), collections.Counter()
    for key, count in counts.items():
        if key[0] == "line":
            lines[key[1]] += 1
            lines_hit[key[1]] += count > 0
        elif key[0] == "branch":
            branches[key[1]] += 1
            branches_hit[key[1]] += count > 0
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
    copies_hit = sum(count > 0 for count in copies.values())

    # UNCOVERED LINES AND BRANCHES
    # Listed beside the merged data, in file and line order, for the review of each one.
    # A line or branch exclusion that matches no point, or whose point was hit, fails the
    # call, because its line has moved or its reason no longer holds.
    missed_code = sorted(key[1:] for key, count in counts.items() if key[0] in ("line", "branch") and not count)
    with open(os.path.join(os.path.dirname(info), "uncovered.txt"), "w") as listing:
        for key in missed_code:
            if len(key) == 2:
                listing.write(f"line   {key[0]}:{key[1]}\n")
            else:
                listing.write(f"branch {key[0]}:{key[1]} {key[2]} variant {key[3]}\n")
    bad_marks = []
    for kind, target, *_ in marks:
        if not marked_hits.get(target):
            bad_marks.append(f"coverage: exclusion {kind} {target} matches no point")
        elif any(marked_hits[target]):
            bad_marks.append(f"coverage: excluded {kind} {target} was hit {sum(marked_hits[target])} times")
    for message in bad_marks:
        print(message)

    # COVER POINTS
    if not points:
        sys.exit("coverage: no cover point in the data")
    used = set()
    missed = []
    excluded_points = 0
    for name in sorted(points):
        rule = next((target for target, _ in point_exclusions if fnmatch.fnmatchcase(name, target)), None)
        if rule:
            used.add(rule)
            excluded_points += 1
            if points[name]:
                print(f"coverage: excluded point {name} was hit {points[name]} times (rule {rule})")
        elif points[name] == 0:
            missed.append(name)
    stale = [target for target, _ in point_exclusions if target not in used]
    for target in stale:
        print(f"coverage: exclusion {target} matches no cover point")
    for name in missed:
        print(f"coverage: cover point not hit: {name}")
    counted = len(points) - excluded_points

    print(f"coverage: lines {line_share:.1f}% ({total_lines_hit}/{total_lines}), "
          f"branches {branch_share:.1f}% ({total_branches_hit}/{total_branches}), "
          f"{excluded_lines} excluded line and branch points, limit {LIMIT:.0f}%")
    print(f"coverage: line copies of module variants {copies_hit}/{len(copies)} hit, not counted as branches")
    print(f"coverage: cover points {counted - len(missed)}/{counted} hit, {excluded_points} excluded, "
          f"tests left out: {left_out}")
    print(f"coverage: {len(missed_code)} line and branch points not hit, listed in uncovered.txt")
    failed = line_share < LIMIT or branch_share < LIMIT or missed or stale or bad_marks
    print("coverage: FAIL" if failed else "coverage: pass")
    return 1 if failed else 0


def rank(runs, root, exclusions_path):
    """Orders the runs of one coverage call by new points per processor second, most first."""
    line_exclusions, point_exclusions, marks = read_exclusions(exclusions_path, root)
    hits, cost = {}, {}
    every = set()
    for data in sorted(glob.glob(os.path.join(runs, "*", "coverage.dat"))):
        folder = os.path.dirname(data)
        name = os.path.basename(folder)
        info = os.path.join(folder, "coverage.info")
        subprocess.run(["verilator_coverage", "-write-info", info, data], check=True, stdout=subprocess.DEVNULL)
        counts = read_coverage(info, data, root, line_exclusions, point_exclusions, marks)[0]
        every |= set(counts)
        hits[name] = {key for key, count in counts.items() if count}
        # Processor seconds, because the wall time of a loaded machine says little.
        match = re.search(r"cpu ([0-9.]+) s on", open(os.path.join(folder, "sim.log")).read())
        if not match:
            sys.exit(f"coverage: no processor time in {folder}/sim.log")
        cost[name] = max(float(match.group(1)), 1.0)
    if not hits:
        sys.exit(f"coverage: no run in {runs}")
    totals = collections.Counter(key[0] for key in every)
    # A cover point weighs as much as a whole unit's worth of lines, so that each is reached early.
    weight = {"line": 1, "branch": 1, "point": 100}
    covered = set()
    spent = 0.0
    left = set(hits)
    print(f"{'test':36s} {'cpu s':>8s} {'sum':>8s} {'lines':>7s} {'branches':>9s} {'points':>9s}")
    while left:
        def gain(name):
            return sum(weight[key[0]] for key in hits[name] - covered)
        best = max(sorted(left), key=lambda name: gain(name) / cost[name])
        if not gain(best):
            break
        left.remove(best)
        covered |= hits[best]
        spent += cost[best]
        have = collections.Counter(key[0] for key in covered)
        print(f"{best:36s} {cost[best]:8.1f} {spent:8.1f} {100 * have['line'] / totals['line']:6.1f}% "
              f"{100 * have['branch'] / totals['branch']:8.1f}% {have['point']:4d}/{totals['point']}")
    print("adding nothing:", " ".join(sorted(left)) or "none")
    return 0


if __name__ == "__main__":
    if sys.argv[1:2] == ["rank"]:
        sys.exit(rank(*sys.argv[2:5]))
    sys.exit(summary(*sys.argv[1:6]))
