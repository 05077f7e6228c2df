#!/usr/bin/env bash
# Line and branch coverage of rtl/ from a Verilator build of the top-level testbench.
# COVERAGE_TESTS names the tests of dv/top/tests.txt to run (all gate tests by default).
set -u
root=${BV_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
export BV_ROOT=$root
out=$root/build/coverage
jobs=${COVERAGE_JOBS:-$(nproc)}
mkdir -p "$out/run"
ln -sfn ../programs "$out/programs"

# BUILD
if [ ! -x "$out/obj/sim" ] || [ -n "$(find "$root/rtl" "$root/dv/top" "$root/dv/models" -newer "$out/obj/sim" -print -quit)" ]; then
  (cd "$out" && verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    --coverage-line -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --top-module tb_top -f "$root/dv/top/tb_top.f" --Mdir obj -o sim -j "$jobs" --build-jobs "$jobs" \
    >build.log 2>&1) || {
    tail -40 "$out/build.log"
    echo "coverage: build failed"
    exit 2
  }
fi

# RUNS
# Random start state is a simulator option, so those tests are left out and counted.
selected=()
left_out=0
wanted=" $(echo ${COVERAGE_TESTS:-}) "
while read -r name flist top seed status rest; do
  case "$name" in '' | '#'*) continue ;; esac
  [ "$status" = gate ] || continue
  if [ "$wanted" != "  " ] && ! [[ "$wanted" == *" $name "* ]]; then continue; fi
  case " $rest " in *" random_start="* | *" build=verilator "*) left_out=$((left_out + 1)); continue ;; esac
  selected+=("$name $seed $rest")
done <"$root/dv/top/tests.txt"

run_one() {
  local name=$1 seed=$2
  shift 2
  local dir=$out/run/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$dir" && timeout "${COVERAGE_TIMEOUT:-3600}" ../../obj/sim +verilator+seed+"$seed" +seed="$seed" "$@" >sim.log 2>&1)
  if grep -q '^PASS' "$dir/sim.log" && [ -f "$dir/coverage.dat" ]; then
    echo "coverage: $name pass"
  else
    echo "coverage: $name FAIL"
  fi
}
export -f run_one
export out
printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one | tee "$out/runs.log"

# MERGE AND SUMMARY
data=$(ls "$out"/run/*/coverage.dat 2>/dev/null)
if [ -z "$data" ]; then
  echo "coverage: no run produced data"
  exit 1
fi
verilator_coverage -write-info "$out/merged.info" $data >/dev/null || exit 1
python3 - "$out/merged.info" "$root" "$left_out" <<'EOF' | tee "$out/summary.txt"
import collections
import os
import sys

info, root, left_out = sys.argv[1], sys.argv[2], sys.argv[3]
lines, lines_hit = collections.Counter(), collections.Counter()
branches, branches_hit = collections.Counter(), collections.Counter()
current = None
for text in open(info):
    text = text.strip()
    if text.startswith("SF:"):
        current = os.path.relpath(text[3:], root)
    elif text.startswith("DA:"):
        count = int(text[3:].split(",")[1])
        lines[current] += 1
        lines_hit[current] += count > 0
    elif text.startswith("BRDA:"):
        taken = text[5:].split(",")[3]
        branches[current] += 1
        branches_hit[current] += taken not in ("-", "0")
files = sorted(f for f in lines if f.startswith("rtl/"))
if not files:
    sys.exit("coverage: no rtl/ file in the data")
print(f"{'file':32s} {'lines':>14s} {'branches':>14s}")
for name in files:
    print(f"{name:32s} {lines_hit[name]:6d}/{lines[name]:<6d} {branches_hit[name]:6d}/{branches[name]:<6d}")
total_lines = sum(lines[f] for f in files)
total_hit = sum(lines_hit[f] for f in files)
total_branches = sum(branches[f] for f in files)
total_branches_hit = sum(branches_hit[f] for f in files)
print(f"coverage: lines {100 * total_hit / total_lines:.1f}% ({total_hit}/{total_lines}), "
      f"branches {100 * total_branches_hit / max(total_branches, 1):.1f}% "
      f"({total_branches_hit}/{total_branches}), {left_out} random-start tests left out")
EOF
if grep -q 'FAIL$' "$out/runs.log"; then
  echo "coverage: some runs failed; their data is left out"
  exit 1
fi
