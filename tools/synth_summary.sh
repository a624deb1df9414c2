#!/usr/bin/env bash
# Synthesis summary and slack check
set -uo pipefail

out=$1
log=$out/synth.log
results=$out/results.txt

fail() {
  echo "synth: FAIL: $*"
  exit 1
}

[ -s "$results" ] || fail "no results in $results"

# Read the figures of the timed netlist
cells=$(awk '$1 == "cells" {print $2}' "$results")
registers=$(awk '$1 == "registers" {print $2}' "$results")
area=$(awk '$1 == "area" {print $2}' "$results")
ideal=$(awk '$1 == "worst" && $2 == "slack" {print $3}' "$results")
[ -n "$cells" ] && [ -n "$registers" ] && [ -n "$area" ] || fail "cells or area missing from $results"
[[ "$ideal" =~ ^-?[0-9.]+$ ]] || fail "worst slack '$ideal' is not a number (no timed path?)"

# Read the slack of the layout estimate
# Under the goal speed the note gives the shortest period instead of a slack.
note=$(grep -o "\[FLOW-040\].*" "$log" | tail -1)
[ -n "$note" ] || fail "no FLOW-040 result note in $log"
period=
if [[ "$note" =~ met\ with\ ([0-9.]+)\ ps\ to\ spare ]]; then
  slack=${BASH_REMATCH[1]}
elif [[ "$note" =~ missed\ by\ ([0-9.]+)\ ps ]]; then
  slack=-${BASH_REMATCH[1]}
elif [[ "$note" =~ period\ comes\ to\ ([0-9.]+)\ ps\ under\ a\ clock\ of\ ([0-9.]+)\ ps ]]; then
  period=${BASH_REMATCH[1]}
  slack=$(awk -v p="$period" -v c="${BASH_REMATCH[2]}" 'BEGIN {print c - p}')
else
  fail "unparsed FLOW-040 note: $note"
fi

printf "synth: %-34s %s\n" "cells" "$cells" "registers" "$registers" "area (um2)" "$area" \
  "setup slack, layout estimate (ps)" "$slack" "setup slack, ideal clock (ps)" "$ideal"
[ -z "$period" ] || printf "synth: %-34s %s\n" "shortest period (ps)" "$period"
grep -h "\[FLOW-042\]" "$log" || true

# List the endpoints that miss under ideal clocks
# These times take wires by fan-out and no clock tree, so they only flag paths to look at.
missed=$(grep -c "slack -" "$out/endpoints.txt" || true)
if [ "$missed" -gt 0 ]; then
  echo "synth: $missed of the 200 worst endpoints miss under ideal clocks; paths in $out/paths.txt"
  grep "slack -" "$out/endpoints.txt" | head -5
fi

awk -v s="$slack" 'BEGIN {exit !(s < 0)}' && fail "setup slack is negative at the slow corner"
echo "synth: 1 passed, 0 failed"
