#!/usr/bin/env bash
# Runs every test listed in dv/*/tests.txt, several at a time, and prints one closing count line.
# A line reads: NAME FILELIST TOP SEED STATUS [PLUSARGS...] [random_start=MODULE] [build=verilator]
# [known=MEASURE,...]
# STATUS is "gate" for a test that must pass, or "known" for a listed known issue. A known
# test counts as known only when it misses the measures that known= names and fails on
# nothing else; otherwise it fails like a gate test.
# build=verilator runs the test in a Verilator build instead of the simulator.
set -u
root=${BV_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
export BV_ROOT=$root
: "${SIM_RUN:?SIM_RUN is not set}"
: "${SIM_RANDOM_START:?SIM_RANDOM_START is not set}"
only=${TESTS:-}
jobs=${TEST_JOBS:-$(nproc)}
# Each simulation gets its share of the cores. Simulations that spread over
# every core starved the single-threaded Verilator build and lint runs beside
# them, which are the longest steps.
threads=${TEST_THREADS:-$(($(nproc) / jobs))}
[ "$threads" -ge 1 ] || threads=1
build=$root/build/test
mkdir -p "$build"

# KNOWN FAILURE
# True when the run ended normally, its final line counts no failure but missed
# measures, and every missed measure is one that the row names.
known_only() {
  local log=$1 named=",$2," line item count missed=0 name
  line=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
  [[ $line == FAIL* ]] || return 1
  IFS=',' read -ra items <<<"${line#*: }"
  for item in "${items[@]}"; do
    read -r count item <<<"$item"
    if [ "$item" = "missed measures" ]; then
      missed=$count
    elif [ "$count" != 0 ]; then
      return 1
    fi
  done
  [ "$missed" -gt 0 ] || return 1
  while read -r _ name _; do
    [[ $named == *",$name,"* ]] || return 1
  done < <(grep '^MISSED ' "$log")
}

# ONE TEST
# Writes the verdict into the test's folder; the summary below reads it back in list order.
run_one() {
  local name=$1 flist=$2 top=$3 seed=$4 status=$5
  shift 5
  local dir=$build/$name
  local log=$dir/sim.log
  local command extra word module rc known=""
  mkdir -p "$dir"
  command=$SIM_RUN
  [ -z "${SIM_THREADS:-}" ] || command="$command ${SIM_THREADS//@THREADS@/$threads}"
  case " $* " in
    *" build=verilator "*) command=${VERILATOR_RUN:?VERILATOR_RUN is not set} ;;
  esac
  command=${command//@LIST@/$root/$flist}
  command=${command//@TOP@/$top}
  command=${command//@SEED@/$seed}
  extra=""
  for word in "$@"; do
    case "$word" in
      random_start=*)
        module=${word#random_start=}
        word=${SIM_RANDOM_START//@SEED@/$seed}
        word=${word//@MODULE@/$module}
        ;;
      build=verilator) continue ;;
      known=*)
        known=${word#known=}
        continue
        ;;
    esac
    extra="$extra $word"
  done
  local started=$SECONDS
  date +%s >"$dir/started"
  (cd "$dir" && timeout "${TEST_TIMEOUT:-900}" $command +seed="$seed" $extra >"$log" 2>&1)
  rc=$?
  echo $((SECONDS - started)) >"$dir/seconds"
  date +%s >"$dir/ended"
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log"; then
    echo pass >"$dir/verdict"
  elif [ "$status" = known ] && [ $rc -eq 0 ] && known_only "$log" "$known"; then
    echo known >"$dir/verdict"
  else
    echo "fail $rc" >"$dir/verdict"
  fi
}
export -f run_one known_only
export build root threads

# SELECTION
# Tests start longest first, so that no long test starts last and leaves cores
# idle at the end. A test's length is the seconds of its last run here, else
# its line in dv/test_seconds.txt, else a guess from its list. Verilator tests
# go ahead of all, because their build is not counted in those seconds.
declare -A recorded
if [ -f "$root/dv/test_seconds.txt" ]; then
  while read -r name seconds; do
    case "$name" in '' | '#'*) continue ;; esac
    recorded[$name]=$seconds
  done <"$root/dv/test_seconds.txt"
fi
selected=()
queue=()
lists=("$root"/dv/top/tests.txt)
for list in "$root"/dv/*/tests.txt; do
  [ "$list" = "$root/dv/top/tests.txt" ] || lists+=("$list")
done
for list in "${lists[@]}"; do
  guess=10
  [ "$list" = "$root/dv/top/tests.txt" ] && guess=120
  while read -r name rest; do
    case "$name" in '' | '#'*) continue ;; esac
    if [ -n "$only" ] && ! [[ " $only " == *" $name "* ]]; then continue; fi
    seconds=$(cat "$build/$name/seconds" 2>/dev/null) || seconds=${recorded[$name]:-$guess}
    case " $rest " in *" build=verilator "*) seconds=100000 ;; esac
    rm -f "$build/$name/verdict" "$build/$name/seconds" "$build/$name/started" "$build/$name/ended"
    selected+=("$name $rest")
    queue+=("$seconds $name $rest")
  done <"$list"
done

printf '%s\n' "${queue[@]}" | sort -s -n -r -k1,1 | cut -d' ' -f2- |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one

# SUMMARY
passed=0
failed=0
known_failed=0
failures=()
for line in "${selected[@]}"; do
  name=${line%% *}
  verdict=$(cat "$build/$name/verdict" 2>/dev/null || echo "fail none")
  case "$verdict" in
    pass)
      result=pass
      passed=$((passed + 1))
      ;;
    known)
      result="fail (known issue)"
      known_failed=$((known_failed + 1))
      ;;
    *)
      result="FAIL (exit ${verdict#fail })"
      failed=$((failed + 1))
      failures+=("$name")
      ;;
  esac
  printf '%-40s %-20s %5ss\n' "$name" "$result" "$(cat "$build/$name/seconds" 2>/dev/null || echo '?')"
  grep -E '^(PASS|FAIL|MEASURE|MISSED)' "$build/$name/sim.log" 2>/dev/null | sed 's/^/    /'
done

echo "tests: $passed passed, $failed failed, $known_failed known failing"
if [ $failed -ne 0 ]; then
  echo "failed: ${failures[*]}"
  exit 1
fi
if [ $((passed + known_failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
