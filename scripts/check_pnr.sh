#!/usr/bin/env bash
# Check one unit's layout reports: timing and port clock arrival at both
# corners, wiring and router DRC
# usage: check_pnr.sh REPORTS_FOLDER LOGS_FOLDER SUMMARY_FILE WC_INSERTION BC_INSERTION
set -u
reports=$1
logs=$2
summary=$3
declare -A insertion_figure=([WC]=${4:-} [BC]=${5:-})
insertion_tolerance=25
status=0
fail() { echo "pnr check: $*"; status=1; }

corners=$reports/6_corners.rpt
drc=$reports/5_route_drc.rpt
route_log=$logs/5_2_route.log
for file in "$corners" "$drc" "$route_log" "$reports/6_finish.rpt"; do
  [ -f "$file" ] || { echo "pnr check: missing $file"; echo "check FAILED (missing report)" > "$summary"; exit 1; }
done
[ "$(tail -n 1 "$corners")" = end ] || fail "$corners is cut short"

: > "$summary"

# Slack of each corner and side
number='^-?[0-9]+(\.[0-9]+)?$'
for corner in WC BC; do
  for side in setup hold; do
    line=$(grep -E "^corner $corner $side " "$corners")
    worst=$(echo "$line" | awk '{ print $5 }')
    total=$(echo "$line" | awk '{ print $7 }')
    if ! [[ $worst =~ $number && $total =~ $number ]]; then
      fail "no $corner $side slack in $corners"
      continue
    fi
    echo "$corner $side worst_slack_ps $worst tns_ps $total" >> "$summary"
    awk -v w="$worst" 'BEGIN { exit !(w + 0 >= 0) }' || fail "$corner $side slack $worst ps"
  done
done

# Clock tree: the spread of insertion delays over all registers, and the
# arrival at the port reference register against the unit's figure in
# flow/units.mk
reference_pins=()
for corner in WC BC; do
  latest=$(awk -v c="$corner" '$1 == "corner" && $2 == c && $3 == "insertion_delay" { print $7 }' "$corners")
  earliest=$(awk -v c="$corner" '$1 == "corner" && $2 == c && $3 == "insertion_delay" { print $5 }' "$corners")
  if [[ $latest =~ $number && $earliest =~ $number ]]; then
    echo "$corner insertion_delay_ps $earliest to $latest" >> "$summary"
  else
    fail "no $corner insertion delay in $corners"
  fi

  line=$(awk -v c="$corner" '$1 == "corner" && $2 == c && $3 == "reference_arrival"' "$corners")
  arrival=$(echo "$line" | awk 'NR == 1 && NF >= 6 && $5 == "pin" { print $4 }')
  pin=${line#* pin }
  figure=${insertion_figure[$corner]}
  if [ "$(echo "$line" | wc -l)" -ne 1 ] || ! [[ $arrival =~ $number ]]; then
    fail "no $corner reference arrival in $corners"
    continue
  fi
  reference_pins+=("$pin")
  echo "$corner reference_arrival_ps $arrival figure_ps ${figure:-none}" >> "$summary"
  if ! [[ $figure =~ $number ]]; then
    fail "no $corner clock figure for this unit in flow/units.mk (reference arrival $arrival ps)"
    continue
  fi
  awk -v d="$arrival" -v f="$figure" -v t="$insertion_tolerance" \
    'BEGIN { e = d - f; if (e < 0) e = -e; exit !(e <= t) }' ||
    fail "$corner reference arrival $arrival ps is more than $insertion_tolerance ps from the unit's figure $figure ps"
done
if [ ${#reference_pins[@]} -gt 0 ]; then
  echo "reference_pin ${reference_pins[0]}" >> "$summary"
  for pin in "${reference_pins[@]}"; do
    [ "$pin" = "${reference_pins[0]}" ] || fail "the corners name different reference pins"
  done
fi

# Hold buffers
hold_buffers=$(awk '$1 == "hold_buffers" { print $2 }' "$corners")
if [[ $hold_buffers =~ ^[0-9]+$ ]]; then
  echo "hold_buffers $hold_buffers" >> "$summary"
else
  fail "no hold buffer count in $corners"
fi

# Wiring
unrouted=$(awk '$1 == "unrouted_nets" { print $2 }' "$corners")
nets=$(awk '$1 == "signal_nets" { print $2 }' "$corners")
if [[ $unrouted =~ ^[0-9]+$ && $nets =~ ^[0-9]+$ ]]; then
  echo "signal_nets $nets unrouted_nets $unrouted" >> "$summary"
  [ "$unrouted" -eq 0 ] || fail "$unrouted nets not routed"
else
  fail "no wiring count in $corners"
fi

# Router DRC: the last count in the log, and the violations in the report
last=$(grep -E 'Number of violations = [0-9]+' "$route_log" | tail -n 1 | sed -E 's/.*= ([0-9]+).*/\1/')
listed=$(grep -c 'violation type' "$drc")
if [[ $last =~ ^[0-9]+$ ]] && grep -q 'Complete detail routing' "$route_log"; then
  echo "router_drc $last listed $listed" >> "$summary"
  [ "$last" -eq 0 ] && [ "$listed" -eq 0 ] || fail "$last router DRC violations ($listed listed)"
else
  fail "no finished detail route in $route_log"
fi

cat "$summary"
if [ $status -eq 0 ]; then echo "pnr check: passed"; else echo "check FAILED" >> "$summary"; fi
exit $status
