#!/usr/bin/env bash
# Line, branch and cover point coverage from a Verilator build of the top-level testbench.
# COVERAGE_TESTS names the tests of dv/top/tests.txt to run (all gate tests by default).
set -u
root=${BV_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
export BV_ROOT=$root
out=$root/build/coverage
jobs=${COVERAGE_JOBS:-$(nproc)}
build_jobs=${COVERAGE_BUILD_JOBS:-$jobs}
mkdir -p "$out/run"
rm -f "$out/times.txt"
ln -sfn ../programs "$out/programs"

# BUILD
# The evaluation code and the testbench classes are optimized, which runs the tests about
# 2.7 times as fast for about a thousand more CPU seconds of build. The coverage tables and the
# initial settling run once, so they stay unoptimized.
optimize="OPT_FAST=${COVERAGE_OPT_FAST:--O1} OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Line and branch points are counted in rtl/ alone. The testbench's own points were
# dropped from the report anyway, and those of the checkers bound into every unit
# cost build and run time. Cover groups are kept by Verilator under coverage_off.
printf '%s\n' '`verilator_config' 'coverage_off -file "*/dv/*"' >"$out/testbench.vlt"
settings="$optimize $(tail -1 "$out/testbench.vlt")"
if [ "$(cat "$out/obj/optimize" 2>/dev/null)" != "$settings" ]; then
  rm -rf "$out/obj"
fi
if [ ! -x "$out/obj/sim" ] || [ -n "$(find "$root/rtl" "$root/dv" \( -name "*.v" -o -name "*.sv" -o -name "*.vh" -o -name "*.f" \) -newer "$out/obj/sim" -print -quit)" ]; then
  (cd "$out" && /usr/bin/time -f "coverage: build %e s wall, %U s user, %S s system" -a -o times.txt \
    verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    --coverage-line --coverage-user -MAKEFLAGS "$optimize" \
    --top-module tb_top "$out/testbench.vlt" -f "$root/dv/top/tb_top.f" --Mdir obj -o sim -j "$build_jobs" --build-jobs "$build_jobs" \
    >build.log 2>&1 && echo "$settings" >obj/optimize) || {
    tail -40 "$out/build.log"
    echo "coverage: build failed"
    exit 2
  }
fi

# RUNS
# Random start state is a simulator option, so those tests are left out and counted, as are
# the tests named in COVERAGE_SKIP. A name in COVERAGE_TESTS that this build cannot run as
# a gate test stops the call. The longest tests start first, and those not yet timed ahead of all.
declare -A seconds
while read -r name time; do
  seconds[$name]=$time
done < <(grep -v '^#' "$root/dv/test_seconds.txt" 2>/dev/null)
selected=()
left_out=0
skipped=0
wanted=" $(echo ${COVERAGE_TESTS:-}) "
unwanted=" $(echo ${COVERAGE_SKIP:-}) "
declare -A found
while read -r name flist top seed status rest; do
  case "$name" in '' | '#'*) continue ;; esac
  [ "$status" = gate ] || continue
  if [ "$wanted" != "  " ] && ! [[ "$wanted" == *" $name "* ]]; then continue; fi
  if [[ "$unwanted" == *" $name "* ]]; then
    skipped=$((skipped + 1))
    continue
  fi
  case " $rest " in
    *" random_start="* | *" build=verilator "*)
      left_out=$((left_out + 1))
      continue
      ;;
  esac
  found[$name]=1
  selected+=("${seconds[$name]:-99999} $name $seed $rest")
done <"$root/dv/top/tests.txt"
for name in $wanted; do
  if [ -z "${found[$name]:-}" ] && ! [[ "$unwanted" == *" $name "* ]]; then
    echo "coverage: $name of COVERAGE_TESTS is no gate test that this build can run"
    exit 2
  fi
done
echo "coverage: ${#selected[@]} tests, $skipped skipped by COVERAGE_SKIP, $left_out random-start or Verilator-only"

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
printf '%s\n' "${selected[@]}" | sort -rn | cut -d' ' -f2- |
  /usr/bin/time -f "coverage: runs %e s wall, %U s user, %S s system" -a -o "$out/times.txt" \
    xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one | tee "$out/runs.log"

# MERGE AND SUMMARY
data=$(ls "$out"/run/*/coverage.dat 2>/dev/null)
if [ -z "$data" ]; then
  echo "coverage: no run produced data"
  exit 1
fi
verilator_coverage -write "$out/merged.dat" -write-info "$out/merged.info" $data >/dev/null || exit 1
python3 "$root/dv/scripts/coverage_report.py" "$out/merged.info" "$out/merged.dat" "$root" \
  "$root/dv/top/coverage_exclusions.txt" "$left_out random-start or Verilator-only and $skipped skipped" | tee "$out/summary.txt"
status=${PIPESTATUS[0]}
cat "$out/times.txt" 2>/dev/null | tee -a "$out/summary.txt"
if grep -q 'FAIL$' "$out/runs.log"; then
  echo "coverage: some runs failed, and their data is left out"
  exit 1
fi
exit "$status"
