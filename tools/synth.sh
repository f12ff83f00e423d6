#!/usr/bin/env bash
# Run synthesis for one top and pull area and worst slack into report.txt
# usage: synth.sh TOP OUTPUT_FOLDER [NAME=VALUE ...]
set -u
tools=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$tools")
top=$1
output=$2
shift 2
mkdir -p "$output"
log=$output/synth.log

SYNTH_THREADS=${SYNTH_THREADS:-2} gatesyn "$tools/synth.tcl" "$top" "$output" "$root" "$@" \
  > "$log" 2>&1
code=$?

# Netlist timing with estimated wires, and the tool's layout estimate with buffers
# Each value is the first line of its form after its marker, and must be a
# number; a progress note printed between them is skipped
number='^-?[0-9]+(\.[0-9]+)?$'
area=$(awk '/^KN-REPORT area/ { on = 1; next } on && /^area / { print $2; exit }' "$log")
slack=$(awk '/^KN-REPORT slack/ { on = 1; next } on && /^worst slack / { print $3; exit }' "$log")
[[ $area =~ $number ]] || area=
[[ $slack =~ $number ]] || slack=
estimate=$(awk '/^KN-REPORT estimate/ { on = 1 } /^KN-REPORT area/ { on = 0 }
  on && /^Path .* slack / { value = $NF + 0; if (!found || value < least) least = value; found = 1 }
  END { if (found) print least }' "$log")
summary=$(grep -m1 'FLOW-040' "$log")
if [ $code -ne 0 ] || [ -z "$area" ] || [ -z "$slack" ]; then
  grep -E '^(ERROR|Warning)' "$log" | head -20
  echo "synth $top: FAILED (exit $code; log $log)"
  exit 1
fi

{
  echo "top $top"
  echo "clock_period_ps 2083"
  echo "area_um2 $area"
  echo "worst_slack_ps $slack"
  echo "layout_estimate_slack_ps ${estimate:-none}"
  echo "tool_summary $summary"
} > "$output/report.txt"
awk '/^KN-REPORT paths/ { on = 1; next } /^KN-REPORT cells/ { on = 0 } on' "$log" > "$output/timing.txt"
awk '/^KN-REPORT estimate/ { on = 1; next } /^KN-REPORT area/ { on = 0 } on' "$log" \
  > "$output/estimate.txt"
awk '/^KN-REPORT cells/ { on = 1; next } /^KN-REPORT end/ { on = 0 } on' "$log" > "$output/cells.txt"

# With SYNTH_KEEP, one line per kept module: name, instances, cells of one,
# cells of all, and the top's own cells last
if [ -n "${SYNTH_KEEP:-}" ]; then
  awk -v top="$top" '
    /^=== design hierarchy ===/ { module = ""; next }
    /^=== .* ===$/ { module = $2; listing = 0; next }
    module != "" && / cells$/ && !(module in cells) { cells[module] = $1; order[++count] = module }
    module == top && /- submodules$/ { listing = 1; next }
    module == top && listing && NF == 3 && $2 == "-" { instances[$3] = $1 }
    END {
      for (i = 1; i <= count; i++) {
        name = order[i]
        if (name == top) continue
        if (!(name in instances)) { print "no instance count for " name > "/dev/stderr"; exit 1 }
        print name, instances[name], cells[name], instances[name] * cells[name]
        total += instances[name] * cells[name]
      }
      if (!(top in cells) || count < 2) { print "no cells by module" > "/dev/stderr"; exit 1 }
      print top, 1, cells[top], cells[top]
      print "total", "-", "-", total + cells[top]
    }' "$output/cells.txt" > "$output/units.txt" ||
    { echo "synth $top: could not count cells by module"; exit 1; }
fi
cat "$output/report.txt"
# A constraint that the tool could not apply (SDC-002) leaves its paths
# untimed or timed wrongly, so the run fails
if grep -q 'SDC-002' "$log"; then
  grep 'SDC-002' "$log" | head -5
  echo "synth $top: a constraint was not applied"
  exit 1
fi
# The gate is the layout estimate (FLOW-040), which times wires and the
# buffers layout adds. The ideal-clock netlist report times wires by fan-out
# alone with no buffering, so it is kept in the report but does not gate.
[ -n "$estimate" ] || { echo "synth $top: no layout estimate in the log"; exit 1; }
awk -v slack="$estimate" 'BEGIN { exit !(slack + 0 >= 0) }' ||
  { echo "synth $top: negative slack in the layout estimate"; exit 1; }
