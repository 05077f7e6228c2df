#!/usr/bin/env bash
# Lints both shipped builds (behavioural RAMs, and ASAP7 macros) with Verilator and slang.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
export BV_ROOT=$root
cd "$root"
status=0

run() {
  echo "== $*"
  if ! "$@"; then
    status=1
  fi
}

run verilator --lint-only -Wall --top-module bv_vpu syn/lint_waivers.vlt -f rtl/bv_vpu.f
run verilator --lint-only -Wall --top-module bv_vpu syn/lint_waivers.vlt syn/asap7_macros.v \
  -f rtl/bv_vpu_asap7.f
run slang --std 1364-2005 -Werror -Wextra --top bv_vpu -f rtl/bv_vpu.f
run slang --std 1364-2005 -Werror -Wextra --top bv_vpu syn/asap7_macros.v -f rtl/bv_vpu_asap7.f

if [ $status -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: clean"
