#!/usr/bin/env python3
"""Deliberate one-line RTL faults: draw them into the table, or run them against their tests."""
import concurrent.futures
import os
import re
import resource
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\n"

# Fault operators, tried in this order on a drawn line; the first that applies is used.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![&|~])&(?![&=])", "|"),
    (r"(?<![&|~])\|(?![|=])", "&"),
    (r"(?<=[\w)\]] )\+(?= [\w(])", "-"),
    (r"(?<=[\w)\]] )-(?= [\w(])", "+"),
    (r"(?<=[\w)\]] )<(?= [\w(])", ">="),
    (r"(?<=[\w)\]] )>(?= [\w(])", "<="),
    (r"~(?=[\w(])", ""),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
]
CONTROL = re.compile(r"valid|ready|state|count|head|tail|busy|kill|free|pending|grant|req|done|full|empty|retire|stall|hold")


def candidates(path):
    """Lines that an operator applies to, outside comments and declarations."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//")[0]
            if not code.strip() or re.match(r"\s*(input|output|module|parameter|localparam|`|wire\s*\[|reg\s*\[|for\s*\()", code):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    rows.append((number, text.rstrip("\n"), pattern, replacement))
                    break
    return rows


def draw(unit, files, count, test, seed):
    """Draw COUNT lines of UNIT with shuf, half in control logic, and append them to the table."""
    pool = {"control": [], "data": []}
    for path in files:
        for number, text, pattern, replacement in candidates(os.path.join(ROOT, path)):
            kind = "control" if CONTROL.search(text) else "data"
            pool[kind].append((path, number, text, pattern, replacement))
    existing = open(TABLE).read().splitlines()[1:] if os.path.exists(TABLE) else []
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing}
    next_id = max([int(row.split("\t")[0][1:]) for row in existing], default=0) + 1
    added = []
    for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
        if share == 0:
            continue
        lines = "\n".join(str(i) for i in range(len(pool[kind])))
        order = subprocess.run(
            ["shuf"] if seed is None else ["shuf", f"--random-source={seed}"],
            input=lines, capture_output=True, text=True, check=True).stdout.split()
        for index in order:
            path, number, text, pattern, replacement = pool[kind][int(index)]
            if (path, str(number)) in taken:
                continue
            new = re.sub(pattern, replacement, text, count=1)
            added.append(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{text.strip()}\t{new.strip()}\t{test}")
            taken.add((path, str(number)))
            next_id += 1
            share -= 1
            if share == 0:
                break
    with open(TABLE, "a") as handle:
        if not existing:
            handle.write(HEADER)
        for row in added:
            handle.write(row + "\n")
    print("\n".join(added))


# Generated test inputs that a mutant's copy reads from its own build folder.
INPUT_DIRS = ("programs", "fpu", "perm")
# A test that could not read its inputs never ran, so its failure is no kill.
NOT_RUN = re.compile(r"cannot (open|read)", re.I)


def mutant_jobs():
    """Rows run at a time; each row's simulation gets its share of the cores."""
    return int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 1))


def apply_fault(source, number, old, new):
    """The text of SOURCE with the fault applied, or None if its line is gone."""
    lines = open(source).read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # the line may have moved since the draw; it is gone only if its text is not found once
        places = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(places) != 1:
            return None
        index = places[0]
    lines[index] = lines[index].replace(old, new)
    return "\n".join(lines)


# A waiver that names a proof of equivalence/ counts only if that proof passes on the row's copy.
PROOF = re.compile(r"equivalence/(\w+)\.sby")


def task_status(folder):
    """The first word of a proof task's status file, PASS when it was decided and held."""
    try:
        return open(os.path.join(folder, "status")).read().split()[0]
    except (OSError, IndexError):
        return "missing"


def prove_one(row, proof):
    """Run the equivalence proof of one row against its mutated module; return the verdict."""
    ident, unit, kind, path, number, old, new, test = row
    work = os.path.join(ROOT, "build", "mutants", ident)
    folder = os.path.join(work, "equivalence")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(folder)
    for source in (os.path.join(ROOT, "rtl"), os.path.join(ROOT, "dv", "mutants", "equivalence")):
        for name in os.listdir(source):
            shutil.copy(os.path.join(source, name), folder)
    mutated = apply_fault(os.path.join(ROOT, path), number, old, new)
    if mutated is None:
        return "line gone"
    module = os.path.splitext(os.path.basename(path))[0]
    mutated = re.sub(rf"^module {module}\b", f"module {module}_mutated", mutated, count=1, flags=re.M)
    open(os.path.join(folder, f"{module}_mutated.v"), "w").write(mutated)

    # The limit is on processor time, so that a loaded machine slows the proof but does not fail it.
    limit = int(os.environ.get("MUTANT_PROOF_CPU_LIMIT", "3600"))
    tasks = subprocess.run(["sby", "--dumptasks", f"{proof}.sby"], cwd=folder, capture_output=True,
                           text=True).stdout.split()
    threads = max(1, (os.cpu_count() or 1) // mutant_jobs())
    with open(os.path.join(work, "proof.log"), "w") as handle:
        code = subprocess.run(
            ["sby", "-j", str(threads), "--prefix", "run", "-f", f"{proof}.sby"], cwd=folder,
            stdout=handle, stderr=subprocess.STDOUT,
            preexec_fn=lambda: resource.setrlimit(resource.RLIMIT_CPU, (limit, limit + 10))).returncode
    passed = [task for task in tasks if task_status(os.path.join(folder, f"run_{task}")) == "PASS"]
    if code == 0 and tasks and len(passed) == len(tasks):
        return f"proved equivalent ({len(tasks)} tasks of {proof}.sby)"
    return f"proof not passed ({len(passed)} of {len(tasks)} tasks, no kill)"


def run_one(row):
    """Apply one fault to a copy of rtl/ and run its test; return the verdict."""
    ident, unit, kind, path, number, old, new, test = row
    work = os.path.join(ROOT, "build", "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "build"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(work, "dv"))
    for name in INPUT_DIRS:
        source = os.path.join(ROOT, "build", name)
        if os.path.isdir(source):
            os.symlink(source, os.path.join(work, "build", name))
    mutated = apply_fault(os.path.join(ROOT, path), number, old, new)
    if mutated is None:
        return "line gone"
    open(os.path.join(work, path), "w").write(mutated)
    threads = max(1, (os.cpu_count() or 1) // mutant_jobs())
    env = dict(os.environ, BV_ROOT=work, TESTS=test, TEST_JOBS="1", TEST_THREADS=str(threads),
               TEST_TIMEOUT=os.environ.get("MUTANT_TIMEOUT", "300"))
    elab = subprocess.run(os.environ["ELAB_CHECK"].split() + ["-f", os.path.join(work, "rtl", "bv_vpu.f")],
                          env=env, cwd=work, capture_output=True, text=True, timeout=300)
    if elab.returncode != 0:
        return "does not build"
    log = os.path.join(work, "run.log")
    with open(log, "w") as handle:
        code = subprocess.run(["bash", os.path.join(ROOT, "dv", "run_tests.sh")], env=env,
                              stdout=handle, stderr=subprocess.STDOUT).returncode
    sim_log = os.path.join(work, "build", "test", test, "sim.log")
    text = open(sim_log).read() if os.path.exists(sim_log) else ""
    if not text or (re.search(os.environ["SIM_BUILD_ERROR"], text) and not re.search(r"^(PASS|FAIL)", text, re.M)
                    and "watchdog" not in text.lower() and "assert" not in text.lower()):
        return "build error (no kill)"
    if NOT_RUN.search(text):
        return "inputs missing (no kill)"
    if "exit 124" in open(log).read():
        return "wall-clock time-out (no kill)"
    verdict_file = os.path.join(work, "build", "test", test, "verdict")
    verdict = open(verdict_file).read().strip() if os.path.exists(verdict_file) else ""
    if code == 0 and verdict == "pass":
        return "SURVIVED"
    if code != 0 and verdict.startswith("fail"):
        return "killed"
    return "harness error (no kill)"


def test_seconds(test):
    """Seconds of the test's last run here, else of dv/test_seconds.txt, else a guess."""
    try:
        return int(open(os.path.join(ROOT, "build", "test", test, "seconds")).read())
    except (OSError, ValueError):
        pass
    try:
        for line in open(os.path.join(ROOT, "dv", "test_seconds.txt")):
            words = line.split()
            if len(words) == 2 and words[0] == test:
                return int(words[1])
    except OSError:
        pass
    return 120 if test.startswith("top_") else 10


def run(selected):
    """Run every selected fault, several at a time; each test must fail."""
    rows = [line.split("\t") for line in open(TABLE).read().splitlines()[1:] if line]
    units = set(selected)
    rows = [row for row in rows if not units or row[1] in units]
    waiver_file = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
    reasons = dict(line.split("\t", 1) for line in open(waiver_file).read().splitlines() if line) \
        if os.path.exists(waiver_file) else {}
    proofs = {ident: PROOF.search(reason).group(1) for ident, reason in reasons.items() if PROOF.search(reason)}
    jobs = mutant_jobs()
    # proofs and the longest tests first, so that the last rows to start are short ones
    order = sorted(range(len(rows)),
                   key=lambda index: (rows[index][0] not in proofs, -test_seconds(rows[index][7])))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {index: pool.submit(prove_one, rows[index], proofs[rows[index][0]])
                   if rows[index][0] in proofs else pool.submit(run_one, rows[index]) for index in order}
        verdicts = [futures[index].result() for index in range(len(rows))]
    results = []
    for row, verdict in zip(rows, verdicts):
        results.append((row[0], row[1], verdict))
        print(f"{row[0]} {row[1]:12s} {verdict}", flush=True)
    proved = [r for r in results if r[2].startswith("proved equivalent")]
    excused = [r for r in results if r[2] != "killed" and r[0] in reasons and r[0] not in proofs]
    survived = [r for r in results if r[2] != "killed" and r not in proved and r not in excused]
    print(f"mutants: {len(results) - len(survived) - len(excused) - len(proved)} killed, "
          f"{len(proved)} proved equivalent, {len(excused)} waived, {len(survived)} not killed")
    return 1 if survived or not results else 0


if __name__ == "__main__":
    if len(sys.argv) >= 2 and sys.argv[1] == "draw":
        draw(sys.argv[2], sys.argv[5:], int(sys.argv[3]), sys.argv[4], os.environ.get("MUTANT_SEED_FILE"))
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    else:
        print("usage: mutants.py draw UNIT COUNT TEST FILES... | run [UNIT...]")
        sys.exit(2)
