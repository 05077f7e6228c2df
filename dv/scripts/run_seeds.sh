#!/usr/bin/env bash
# Runs the random program of every seed in SEEDS with the plusargs in ARGS,
# JOBS at a time. KIND names the program family (randall by default, rand or randx).
set -u
root=${BV_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
export BV_ROOT=$root
: "${SIM_RUN:?SIM_RUN is not set}"
export kind=${KIND:-randall}
export ARGS=${ARGS:-}

# ONE SEED
run_seed() {
  local seed=$1
  local dir=$root/build/random/run_${kind}_$seed
  local command
  mkdir -p "$dir"
  command=${SIM_RUN//@LIST@/$root/dv/top/tb_top.f}
  command=${command//@TOP@/tb_top}
  command=${command//@SEED@/$seed}
  (cd "$dir" && timeout "${TEST_TIMEOUT:-900}" $command +seed="$seed" \
    +program=../../programs/${kind}_$seed $ARGS >sim.log 2>&1)
  if [ $? -eq 0 ] && grep -q '^PASS' "$dir/sim.log"; then
    echo "${kind}_$seed pass"
  else
    echo "${kind}_$seed FAIL (build/random/run_${kind}_$seed/sim.log)"
  fi
}
export -f run_seed
export root

# SUMMARY
results=$(printf '%s\n' ${SEEDS:?SEEDS is not set} | xargs -P "${JOBS:-1}" -I{} bash -c 'run_seed {}' | tee /dev/stderr)
passed=$(grep -c ' pass$' <<<"$results")
failed=$(grep -c ' FAIL ' <<<"$results")
echo "random: $passed passed, $failed failed"
[ "$failed" -eq 0 ] || { echo "failed: $(grep ' FAIL ' <<<"$results" | cut -d' ' -f1 | tr '\n' ' ')"; exit 1; }
