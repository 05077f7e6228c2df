#!/usr/bin/env bash
# Runs one proof job, named FILE-TASK, and prints its verdict with the bound it was checked to.
set -u
job=$1
file=${job%%-*}
task=${job#*-}
root=$(cd "$(dirname "$0")/../.." && pwd)
dir=$root/build/formal/$job
mkdir -p "$root/build/formal"
started=$SECONDS
(cd "$root/dv/formal" && sby -f "$file.sby" -d "$dir" "$task") >"$dir.log" 2>&1
rc=$?

# An engine that is stopped by the time limit, or leaves a property open, ends without PASS.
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
fi
echo "formal: $file $task (${task##*_} size): $scope, $verdict, $((SECONDS - started)) s"
[ "$verdict" = pass ] || { tail -5 "$dir.log"; exit 1; }
