#!/usr/bin/env bash
# Summary of one synthesized unit: build folder, unit. Fails on a missing
# report or line.
set -euo pipefail
unit=$1
build=$2
stat=$build/reports/asap7/$unit/base/synth_stat.txt
timing=$build/$unit/timing.rpt

fail() {
  echo "synth: $unit: $1" >&2
  exit 1
}

[ -s "$stat" ] || fail "no $stat"
[ -s "$timing" ] || fail "no $timing"
grep -q "^end of report" "$timing" || fail "timing report cut short"
! grep -qE "^(Error|Warning( [0-9]+)?: .*(not found|unknown))" "$timing" || fail "sta errors in $timing"

cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$stat")
area=$(sed -n "s/^ *Chip area for module .*: \([0-9.]*\)$/\1/p" "$stat" | head -n 1)
wns=$(sed -n 's/^worst setup slack \(-\?[0-9.]*\) ps$/\1/p' "$timing")
tns=$(sed -n 's/^total negative slack \(-\?[0-9.]*\) ps$/\1/p' "$timing")
nfail=$(sed -n 's/^failing endpoints \([0-9]*\)$/\1/p' "$timing")
ngroup=$(sed -n 's/^failing groups \([0-9]*\)$/\1/p' "$timing")
[ -n "$cells" ] || fail "no cell count in $stat"
[ -n "$area" ] || fail "no area in $stat"
[ -n "$wns" ] || fail "no worst slack in $timing"
[ -n "$tns" ] || fail "no total negative slack in $timing"
[ -n "$nfail" ] || fail "no failing endpoint count in $timing"
[ -n "$ngroup" ] || fail "no failing group count in $timing"

echo "== $unit"
echo "cells                 $cells"
echo "area                  $area um2 with macros"
grep "^macro " "$timing" || echo "macros                none"
echo "worst setup slack     $wns ps"
echo "total negative slack  $tns ps"
echo "failing endpoints     $nfail in $ngroup registers, macros or output ports"
grep -q "^port paths [0-9]*$" "$timing" || fail "no port path count in $timing"
sed -n '/^slack_ps depth/,/^port paths/p' "$timing" | sed '$d'
echo "-- paths from an input port to an output port, $(sed -n 's/^port paths //p' "$timing") pairs"
sed -n '/^slack_ps bits output input/,/^end of report/p' "$timing" | sed '$d'
