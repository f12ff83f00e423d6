#!/usr/bin/env bash
# Check one unit's layout reports: timing at both corners, wiring and router DRC
# usage: check_pnr.sh REPORTS_FOLDER LOGS_FOLDER SUMMARY_FILE
set -u
reports=$1
logs=$2
summary=$3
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
