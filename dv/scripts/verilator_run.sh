#!/usr/bin/env bash
# Builds a testbench with Verilator in the current folder and runs it: FILELIST TOP SEED PLUSARGS...
set -u
list=$1
top=$2
seed=$3
shift 3
verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --top-module "$top" -f "$list" --Mdir obj -o sim -j "$(nproc)" --build-jobs "$(nproc)" >build.log 2>&1 || {
  tail -40 build.log
  echo "verilator: build failed"
  exit 2
}
exec obj/sim +verilator+seed+"$seed" "$@"
