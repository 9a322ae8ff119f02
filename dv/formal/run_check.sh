#!/bin/sh
# Runs one proof, FILE.TASK for dv/formal/FILE.sby, and prints one PASS or
# FAIL line. Usage: run_check.sh BUILD_DIR TIMEOUT FILE.TASK
build=$1
limit=$2
check=$3
file=${check%%.*}
task=${check#*.}
dir=$build/formal/$file-$task
log=$build/formal/$file-$task.log
sby_file=dv/formal/$file.sby

if [ ! -f "$sby_file" ]; then
  echo "FAIL formal:$file-$task (no $sby_file)"
  exit 1
fi

# The task's own mode and depth, else the file's
mode=$(sed -n "s/^$task: mode \([a-z]*\)/\1/p" "$sby_file" | head -n 1)
[ -n "$mode" ] || mode=$(sed -n "s/^mode \([a-z]*\)/\1/p" "$sby_file" | head -n 1)
depth=$(sed -n "s/^$task: depth \([0-9]*\)/\1/p" "$sby_file" | head -n 1)
[ -n "$depth" ] || depth=$(sed -n "s/^depth \([0-9]*\)/\1/p" "$sby_file" | head -n 1)
engines=$(sed -n '/^\[engines\]/,/^\[/p' "$sby_file" | sed -e '1d' -e '/^\[/d' -e '/^$/d')
engine=$(echo "$engines" | sed -n "s/^$task: \(.*\)/\1/p" | head -n 1)
if [ -z "$engine" ]; then
  engine=$(echo "$engines" | grep -v ':' | head -n 1)
fi
if grep -q '^# one-step' "$sby_file"; then
  # A harness without state: depth 1 covers every input
  kind="unbounded, one step"
elif [ "$mode" = bmc ]; then
  kind="bounded, depth $depth"
elif [ "$mode" = prove ] && [ "${engine%% *}" = smtbmc ]; then
  kind="unbounded, induction depth ${depth:-20}"
else
  kind=unbounded
fi

mkdir -p "$build/formal"
rm -rf "$dir"
start=$(date +%s)
# Yosys's abc hangs when TMPDIR is long, so every run uses /tmp
TMPDIR=/tmp timeout "$limit" sby -f "$sby_file" "$task" -d "$dir" > "$log" 2>&1
seconds=$(($(date +%s) - start))
if grep -q 'DONE (PASS, rc=0)' "$dir/logfile.txt" 2> /dev/null; then
  echo "PASS formal:$file-$task ($kind, ${seconds} s)"
  exit 0
fi
status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir/logfile.txt" 2> /dev/null | tail -n 1)
echo "FAIL formal:$file-$task (${status:-no result}; log: $log)"
exit 1
