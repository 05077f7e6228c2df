#!/usr/bin/env bash
# Runs every test listed in dv/*/tests.txt and prints one closing count line.
# A line reads: NAME FILELIST TOP SEED STATUS [PLUSARGS...] [random_start=MODULE]
# STATUS is "gate" for a test that must pass, or "known" for a listed known issue.
set -u
root=${BV_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
export BV_ROOT=$root
run_template=${SIM_RUN:?SIM_RUN is not set}
random_template=${SIM_RANDOM_START:?SIM_RANDOM_START is not set}
only=${TESTS:-}
build=$root/build/test
mkdir -p "$build"

passed=0
failed=0
known_failed=0
failures=()

for list in "$root"/dv/*/tests.txt; do
  while read -r name flist top seed status args; do
    case "$name" in ''|'#'*) continue ;; esac
    if [ -n "$only" ] && ! [[ " $only " == *" $name "* ]]; then continue; fi
    dir=$build/$name
    mkdir -p "$dir"
    log=$dir/sim.log
    command=${run_template//@LIST@/$root/$flist}
    command=${command//@TOP@/$top}
    command=${command//@SEED@/$seed}
    extra=""
    for word in $args; do
      case "$word" in
        random_start=*)
          module=${word#random_start=}
          word=${random_template//@SEED@/$seed}
          word=${word//@MODULE@/$module}
          ;;
      esac
      extra="$extra $word"
    done
    (cd "$dir" && timeout "${TEST_TIMEOUT:-900}" $command +seed="$seed" $extra >"$log" 2>&1)
    rc=$?
    if [ $rc -eq 0 ] && grep -q '^PASS' "$log"; then
      result=pass
      passed=$((passed + 1))
    elif [ "$status" = known ]; then
      result="fail (known issue)"
      known_failed=$((known_failed + 1))
    else
      result="FAIL (exit $rc)"
      failed=$((failed + 1))
      failures+=("$name")
    fi
    printf '%-40s %s\n' "$name" "$result"
    grep -E '^(PASS|FAIL|MEASURE)' "$log" | sed 's/^/    /'
  done <"$list"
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
