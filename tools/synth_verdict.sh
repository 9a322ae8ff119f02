#!/bin/sh
# One PASS or FAIL line for a synthesis run of make synth.
# Usage: synth_verdict.sh NAME SUMMARY STATUS SECONDS LOG
# STATUS is the exit status of the gatesyn run (124: time limit). Every
# section that tools/synth.tcl writes must be in SUMMARY, and the worst setup
# slack by the layout estimate must not be negative.

name=$1
summary=$2
status=$3
seconds=$4
log=$5

fail() {
  echo "FAIL $name ($1; ${seconds} s; log: $log)"
  exit 1
}

if [ "$status" -eq 124 ]; then
  fail "timed out"
elif [ "$status" -ne 0 ]; then
  fail "gatesyn exit status $status"
elif [ ! -s "$summary" ]; then
  fail "no $summary"
fi

for section in "^Build " "^  cells [0-9]*, registers [0-9]*, macros [0-9]*, area " \
  "^  worst setup slack " "^  Worst paths by the layout estimate" "^  Ten worst endpoints" "^  Worst endpoint of each unit" \
  "^  Registers and macros of each unit"; do
  grep -q "$section" "$summary" || fail "no line '$section' in $summary"
done

estimate=$(sed -n 's/^  worst setup slack \(-\{0,1\}[0-9.]*\) ps by the layout estimate, .*/\1/p' "$summary")
ideal=$(sed -n 's/.* by the layout estimate, \(-\{0,1\}[0-9.]*\) ps with ideal clock.*/\1/p' "$summary")
sizes=$(sed -n 's/^  \(cells [0-9]*, registers [0-9]*, macros [0-9]*\), area .*/\1/p' "$summary")
[ -n "$estimate" ] && [ -n "$ideal" ] && [ -n "$sizes" ] || fail "unparsed slack or size line in $summary"

figures="worst setup slack $estimate ps by the layout estimate, $ideal ps ideal clock; $sizes; ${seconds} s"
if awk "BEGIN { exit !($estimate < 0) }"; then
  echo "FAIL $name ($figures)"
  exit 1
fi
echo "PASS $name ($figures)"
