#!/bin/bash
# Proves the routed netlist of one unit equal to its RTL with eqcheck.
# Arguments: the unit and its layout folder (build/pnr/UNIT). From the environment,
# EQUIV_WALL_S (7200 by default) the wall budget, EQUIV_THREADS (3) the threads and, where set,
# EQUIV_RSS_GB the memory budget, EQUIV_CERT_GB the certificate's disk budget and
# EQUIV_SEARCH the search mode (all, moved).
set -euo pipefail
unit=$1
folder=$(realpath "$2")
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
netlist=$folder/results/asap7/$unit/base/6_final.v
test -f "$netlist" || { echo "equiv: no routed netlist $netlist"; exit 1; }
test -d "$folder/synth/stages" || { echo "equiv: no synthesis stages in $folder/synth"; exit 1; }

# The checker takes its inputs from a folder below its own, with no links.
work=$folder/equiv
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$folder/synth/stages" "$work/in/stages"

libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    libs+=("$lib")
  done
done
macro_libs=("$lib_dir/fakeregfile_64x64.lib" "$lib_dir/fakeregfile_128x64.lib")
lib_args=()
for lib in "${macro_libs[@]}"; do
  lib_args+=(--lib "$lib")
done

gatesyn ref --top "$unit" "${lib_args[@]}" --empty-blackboxes \
  --findings "$work/in/ref.found" -o "$work/in/ref.v" \
  -f "$BV_ROOT/rtl/bv_vpu_asap7.f" "$BV_ROOT/syn/asap7_macros.v" > "$work/ref.log" 2>&1

# An x of the RTL (a constant, or a read past the end of a vector) is a value
# it leaves free, so it may match anything in the netlist. Undriven nets and z
# are refused rather than proved less.
if grep -Eq '^(z|undriven|stop) ' "$work/in/ref.found"; then
  echo "equiv: the reference of $unit has findings that the job does not handle:"
  grep -E '^(z|undriven|stop) ' "$work/in/ref.found" | head
  exit 1
fi
python3 "$BV_ROOT/tools/equiv_merge_hints.py" "$work/in/ref.v" "$work/in/stages/ladder.txt" "$work/in/merge.lec"

golden_x=free
if grep -Eq '^(x|full_case|parallel_case) ' "$work/in/ref.found"; then
  golden_x=dont_care
  echo "equiv: x of the RTL taken as free values:"
  grep -E '^(x|full_case|parallel_case) ' "$work/in/ref.found"
fi

# Leave EQUIV_RSS_GB unset unless memory is short. The checker gives the synthesis
# stages only a share of that budget and restarts without them once they pass it,
# which it did on the sequencer at 8 GB. Without a budget that check passed at a peak of 8 GB.
lib_list=$(printf "'%s', " "${libs[@]}" "${macro_libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages', 'in/merge.lec']
ignored_cells: ['TAPCELL*']
budget_wall_s: ${EQUIV_WALL_S:-7200}
threads: ${EQUIV_THREADS:-3}
${EQUIV_RSS_GB:+budget_rss_gb: $EQUIV_RSS_GB}
${EQUIV_CERT_GB:+budget_cert_gb: $EQUIV_CERT_GB}
${EQUIV_SEARCH:+search: $EQUIV_SEARCH}
report_json: 'report.json'
log_file: 'equiv.log'
JOB
cd "$work"
eqcheck --config job.yaml > run.log 2>&1 && status=0 || status=$?
tail -5 run.log

# Outcome, time, memory and what stayed open, from the report
python3 - report.json <<'SUMMARY' || { echo "equiv: no readable report"; test "$status" != 0 || status=1; }
import json
import sys

report = json.load(open(sys.argv[1]))
resources = report["resources"]
points = report["designs"][1]["compare_points"]
print(f"equiv: {report['verdict']} (exit {report['exit_code']}) after {resources['wall_s']:.0f} s,"
      f" {resources['cpu_s']:.0f} s processor, peak {resources['peak_rss_mb'] / 1024:.1f} GB,"
      f" {resources['hardware_threads']} threads, {points['open']} of {points['common']} compare points open")
print(f"equiv: hints {report['hints']}")
SUMMARY
exit $status
