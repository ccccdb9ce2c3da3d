#!/usr/bin/env bash
# Layout check of one unit: build folder, unit. Fails on a missing report or
# line, an unrouted or open net, a router DRC violation, a port delay not
# taken from the clock tree, a slew, capacitance or fanout violation, or a
# negative slack at either corner.
set -euo pipefail
build=$1
unit=$2
reports=$build/reports/asap7/$unit/base
logs=$build/logs/asap7/$unit/base
corners=$build/$unit/corners.rpt
status=0

fail() {
  echo "pnr: $unit: $1" >&2
  exit 1
}

miss() {
  echo "pnr: $unit: $1" >&2
  status=1
}

# REPORTS
[ -s "$logs/6_report.log" ] || fail "no $logs/6_report.log, the flow did not finish"
[ -s "$logs/5_2_route.json" ] || fail "no $logs/5_2_route.json"
[ -s "$corners" ] || fail "no $corners"
grep -q "^end of report$" "$corners" || fail "$corners cut short"

# ROUTING
drc=$(sed -n 's/^[[:space:]]*"detailedroute__route__drc_errors": *\([0-9]*\),\?$/\1/p' "$logs/5_2_route.json")
[ -n "$drc" ] || fail "no router DRC count in $logs/5_2_route.json"
read -r nets unrouted open < <(sed -n 's/^nets \([0-9]*\) unrouted \([0-9]*\) open \([0-9]*\)$/\1 \2 \3/p' "$corners") || true
[ -n "${open:-}" ] || fail "no routed net count in $corners"
read -r cells macros < <(sed -n 's/^cells \([0-9]*\) macros \([0-9]*\)$/\1 \2/p' "$corners") || true
[ -n "${macros:-}" ] || fail "no cell count in $corners"
[ "$nets" -gt 0 ] || fail "no signal nets in $corners"

echo "== $unit"
echo "cells                 $cells, $macros macros"
echo "signal nets           $nets, $unrouted unrouted, $open open"
echo "router DRC errors     $drc"
[ "$unrouted" -eq 0 ] || miss "$unrouted unrouted nets"
[ "$open" -eq 0 ] || miss "$open open nets, listed in $logs/corners.log"
[ "$drc" -eq 0 ] || miss "$drc router DRC violations"

# CLOCK AT THE PORTS
# Every port delay must be taken from the clock pin of one flop of the tree.
read -r delays unreferenced references < <(sed -n 's/^port delays \([0-9]*\) unreferenced \([0-9]*\) references \([0-9]*\)$/\1 \2 \3/p' "$corners") || true
[ -n "${references:-}" ] || fail "no port delay count in $corners"
reference=$(sed -n 's/^reference \(.*\)$/\1/p' "$corners")
for corner in slow fast; do
  tree=$(sed -n "s/^tree $corner flops \([0-9]*\) min \([0-9.]*\) median \([0-9.]*\) max \([0-9.]*\)$/\1 flops, \2 to \4 ps, median \3 ps/p" "$corners")
  [ -n "$tree" ] || fail "no $corner clock tree line in $corners"
  printf '%-21s %s\n' "$corner clock tree" "$tree"
done
printf '%-21s %s\n' "port reference" "${reference:-none}"
[ "$delays" -gt 0 ] || miss "no port delays in the final SDC"
[ "$unreferenced" -eq 0 ] || miss "$unreferenced port delays not taken from the clock tree"
[ "$references" -eq 1 ] || miss "$references reference pins for the port delays, not one"

# ELECTRICAL LIMITS
for corner in WC BC all; do
  where=$([ "$corner" = all ] && echo "over both corners" || echo "at $corner")
  read -r slew cap fanout < <(sed -n "s/^limits $corner slew \([0-9]*\) capacitance \([0-9]*\) fanout \([0-9]*\)$/\1 \2 \3/p" "$corners") || true
  [ -n "${fanout:-}" ] || fail "no $corner slew, capacitance and fanout counts in $corners"
  printf '%-21s %s slew, %s capacitance, %s fanout\n' "$corner limit violations" "$slew" "$cap" "$fanout"
  [ "$slew" -eq 0 ] || miss "$slew max slew violations $where"
  [ "$cap" -eq 0 ] || miss "$cap max capacitance violations $where"
  [ "$fanout" -eq 0 ] || miss "$fanout max fanout violations $where"
  unset slew cap fanout where
done
for check in slew capacitance fanout; do
  limit=$(sed -n "s/^limit $check \([0-9.e+-]*\|none\)$/\1/p" "$corners")
  [ -n "$limit" ] || fail "no $check limit in $corners"
  printf '%-21s %s\n' "max $check limit" "$limit"
done
# A count against no limit would never rise above zero, so a missing limit
# fails. The fanout limit comes from the SDC, the others from the libraries.
for check in slew capacitance fanout; do
  ! grep -q "^limit $check none$" "$corners" || miss "no max $check limit, $check not checked"
done

# TIMING
for corner in WC BC; do
  for check in max min; do
    line=$(grep "^corner $corner $check worst " "$corners") || fail "no $corner $check slack in $corners"
    read -r worst tns < <(echo "$line" | sed -n 's/^corner [A-Z]* [a-z]* worst \(-\?[0-9.]*\) tns \(-\?[0-9.]*\)$/\1 \2/p') || true
    [ -n "${tns:-}" ] || fail "unparsed line in $corners: $line"
    name=$([ "$check" = max ] && echo setup || echo hold)
    # A corner with no timed path reports an infinite slack, which would pass.
    if awk -v s="$worst" 'BEGIN { exit !(s >= 1e9) }'; then
      fail "no timed $name path at $corner"
    fi
    printf '%-21s %s ps, total negative %s ps\n' "$corner $name slack" "$worst" "$tns"
    # A written -0.0 counts as negative too.
    if [[ $worst == -* ]]; then
      miss "negative $name slack at $corner"
    fi
    unset worst tns
  done
done
exit $status
