#!/usr/bin/env bash
# Runs the random program of every seed in SEEDS with the plusargs in ARGS.
set -u
root=${BV_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
export BV_ROOT=$root
: "${SIM_RUN:?SIM_RUN is not set}"
passed=0
failed=0
failures=()
for seed in ${SEEDS:?SEEDS is not set}; do
  dir=$root/build/random/run_$seed
  mkdir -p "$dir"
  command=${SIM_RUN//@LIST@/$root/dv/top/tb_top.f}
  command=${command//@TOP@/tb_top}
  command=${command//@SEED@/$seed}
  (cd "$dir" && timeout "${TEST_TIMEOUT:-900}" $command +seed="$seed" \
    +program=../../programs/rand_$seed ${ARGS:-} >sim.log 2>&1)
  if [ $? -eq 0 ] && grep -q '^PASS' "$dir/sim.log"; then
    passed=$((passed + 1))
    echo "rand_$seed pass"
  else
    failed=$((failed + 1))
    failures+=("rand_$seed")
    echo "rand_$seed FAIL (build/random/run_$seed/sim.log)"
  fi
done
echo "random: $passed passed, $failed failed"
[ $failed -eq 0 ] || { echo "failed: ${failures[*]}"; exit 1; }
