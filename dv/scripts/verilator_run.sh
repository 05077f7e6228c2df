#!/usr/bin/env bash
# Builds a testbench with Verilator and runs it in the current folder: FILELIST TOP [SEED PLUSARGS...]
set -u
list=$1
top=$2
shift 2
root=${BV_ROOT:?BV_ROOT is not set}
model=$root/build/verilator/$top-$(basename "$list" .f)
mkdir -p "$model"

# BUILD
# Every test of one filelist and top runs the same build. The lock holds a
# second test until the first has built it, and Verilator leaves a build whose
# sources and options are unchanged as it is.
exec 9>"$model/lock"
flock 9
(cd "$model" && verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  -fno-reorder -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --top-module "$top" -f "$list" --Mdir obj -o sim -j "$(nproc)" --build-jobs "$(nproc)" >build.log 2>&1) || {
  tail -40 "$model/build.log"
  echo "verilator: build failed"
  exit 2
}
exec 9>&-

# RUN
# Without a seed the build is all.
[ $# -gt 0 ] || exit 0
seed=$1
shift
exec "$model/obj/sim" +verilator+seed+"$seed" "$@"
