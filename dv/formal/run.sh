#!/usr/bin/env bash
# Runs one proof job, named FILE-TASK, and prints its verdict with the bound it was checked to.
set -u
job=$1
file=${job%%-*}
task=${job#*-}
root=$(cd "$(dirname "$0")/../.." && pwd)
dir=$root/build/formal/$job
limit=${FORMAL_CPU_LIMIT:-3600}
mkdir -p "$root/build/formal"
started=$SECONDS

# The limit is on processor time, per process, and there is no wall-clock limit. A loaded
# machine then slows a job down but never turns its pass into a time-out.
rm -rf "$dir"
(ulimit -S -t "$limit" && ulimit -H -t $((limit + 10)) && cd "$root/dv/formal" && sby -f "$file.sby" -d "$dir" "$task") >"$dir.log" 2>&1
rc=$?
times >"$dir.times"
processor=$(awk 'NR == 2 {
  total = 0
  for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
  printf "%d", total
}' "$dir.times")

# An engine that is stopped by the limit, or leaves a property open, ends without PASS.
mode=$(awk '$1 == "mode" { print $2 }' "$dir/config.sby" 2>/dev/null)
depth=$(awk '$1 == "depth" { print $2 }' "$dir/config.sby" 2>/dev/null)
case "$mode" in
  prove) scope="unbounded proof" ;;
  bmc) scope="bounded check to depth $depth" ;;
  cover) scope="covers within depth $depth" ;;
  *) scope="no configuration read" ;;
esac
verdict="FAIL (exit $rc)"
if [ "$rc" -eq 0 ] && grep -q 'DONE (PASS' "$dir/logfile.txt" 2>/dev/null; then
  verdict=pass
elif grep -q 'returncode=-24)\|returncode=-9)' "$dir/logfile.txt" 2>/dev/null; then
  verdict="FAIL (processor-time limit of $limit s reached)"
fi
echo "formal: $file $task (${task##*_} size): $scope, $verdict, $((SECONDS - started)) s wall, $processor s processor"
[ "$verdict" = pass ] || { tail -5 "$dir.log"; exit 1; }
