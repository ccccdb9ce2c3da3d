#!/usr/bin/env bash
# Summary of the linked imd_top: build folder. Fails on a missing report or
# line, or on a negative worst setup slack.
set -euo pipefail
build=$1
stat=$build/imd_top/stat.txt
timing=$build/imd_top/timing.rpt

fail() {
  echo "synth: imd_top: $1" >&2
  exit 1
}

[ -s "$stat" ] || fail "no $stat"
[ -s "$timing" ] || fail "no $timing"
grep -q "^end of report" "$timing" || fail "timing report cut short"
! grep -qE "^Error|^Warning( [0-9]+)?: .*(not found|unknown|black box|mismatch)" "$timing" \
  || fail "sta errors in $timing"

field() {
  local value
  value=$(sed -n "s/^$1 \\(-\\?[0-9.]*\\)\\( ps\\)\\?$/\\1/p" "$timing" | head -n 1)
  [ -n "$value" ] || fail "no '$1' in $timing"
  echo "$value"
}

ports=$(field "unit port lists match")
units=$(field "unit instances")
leaves=$(field "leaf instances")
wns=$(field "worst setup slack")
tns=$(field "total negative slack")
nfail=$(field "failing endpoints")
ngroup=$(field "failing groups")
ncross=$(field "unit crossing endpoints")
wcross=$(field "worst crossing slack")
ncgroup=$(field "crossing groups")
nchain=$(field "unit chains")
glue=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$stat")
[ -n "$glue" ] || fail "no cell count in $stat"

echo "== imd_top, units linked"
echo "unit netlists          $ports, port lists equal to imd_top's"
echo "unit instances         $units"
echo "leaf instances         $leaves"
echo "imd_top's own cells    $glue with the unit instances"
grep "^macro " "$timing" || echo "macros                 none"
echo "worst setup slack      $wns ps"
echo "total negative slack   $tns ps"
echo "failing endpoints      $nfail in $ngroup registers or macros"
echo "crossing endpoints     $ncross, worst slack $wcross ps in $ncgroup registers or macros"
echo "unit chains crossed    $nchain"
echo "-- failing paths"
sed -n '/^failing groups/,/^unit crossing endpoints/p' "$timing" | sed '1d;$d'
echo "-- paths between units"
sed -n '/^crossing groups/,/^unit chains/p' "$timing" | sed '1d;$d'
echo "-- paths between units by the units they cross"
sed -n '/^unit chains/,/^Startpoint/p' "$timing" | sed '1d;$d'

if awk -v s="$wns" 'BEGIN { exit !(s < 0) }'; then
  fail "negative setup slack $wns ps"
fi
