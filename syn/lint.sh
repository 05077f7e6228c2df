#!/usr/bin/env bash
# Lints both shipped builds (behavioural RAMs, and ASAP7 macros) with Verilator and slang.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export BV_ROOT=$root
cd "$root"
logs=$root/build/lint
mkdir -p "$logs"

# The four runs are independent, so they run side by side and report in order.
# Verilator's statement reorder is turned off because it only optimises the
# model, which lint never builds, and it took over a third of each run.
commands=(
  "verilator --lint-only -Wall -fno-reorder --top-module bv_vpu syn/lint_waivers.vlt -f rtl/bv_vpu.f"
  "verilator --lint-only -Wall -fno-reorder --top-module bv_vpu syn/lint_waivers.vlt syn/asap7_macros.v -f rtl/bv_vpu_asap7.f"
  "slang --std 1364-2005 -Werror -Wextra --top bv_vpu -f rtl/bv_vpu.f"
  "slang --std 1364-2005 -Werror -Wextra --top bv_vpu syn/asap7_macros.v -f rtl/bv_vpu_asap7.f"
)
pids=()
for index in "${!commands[@]}"; do
  $(echo "${commands[$index]}") >"$logs/run$index.log" 2>&1 &
  pids+=($!)
done

status=0
for index in "${!commands[@]}"; do
  echo "== ${commands[$index]}"
  if ! wait "${pids[$index]}"; then
    status=1
  fi
  cat "$logs/run$index.log"
done

if [ $status -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: clean"
