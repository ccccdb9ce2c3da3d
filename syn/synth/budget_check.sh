#!/usr/bin/env bash
# Port budget check: the unit port lists as imd_top connects them (the
# unit_ports.v of the linked run) and a folder of budget files. Fails unless
# every unit has a budget file of this tree's RTL (syn/synth/rtl_sum.sh) and
# every bit of every unit port but the clock and the reset has a budget line,
# and on a line that names a port or bit the unit lacks.
set -euo pipefail
ports=$1
folder=$2
sum=$("$(dirname "$0")"/rtl_sum.sh)

fail() {
  echo "budget check: $1" >&2
  exit 1
}

[ -s "$ports" ] || fail "no port list $ports"
[ -d "$folder" ] || fail "no folder $folder"

units=$(sed -n 's/^module \([A-Za-z0-9_]*\)(.*$/\1/p' "$ports")
[ -n "$units" ] || fail "no module in $ports"
for unit in $units; do
  file=$folder/$unit.tcl
  [ -s "$file" ] || fail "no budget file $file"
  stamp=$(sed -n 's/^# rtl \([0-9a-f]*\)$/\1/p' "$file")
  [ -n "$stamp" ] || fail "$file names no RTL checksum"
  [ "$stamp" = "$sum" ] || fail "$file was written from other RTL ($stamp, this tree $sum)"
done

# Each port bit as "unit direction port bit", with - for a scalar, wanted
# from the port list and budgeted from the files.
wanted=$(awk '
  /^module / { sub(/^module /, ""); sub(/\(.*/, ""); unit = $0; next }
  /^endmodule/ { unit = ""; next }
  unit != "" && $1 ~ /^(input|output|inout)$/ {
    name = $NF; sub(/;$/, "", name)
    if (name == "clk_i" || name == "rst_ni") next
    if ($2 ~ /^\[[0-9]+:[0-9]+\]$/) {
      split(substr($2, 2, length($2) - 2), range, ":")
      low = range[1] < range[2] ? range[1] : range[2]
      high = range[1] < range[2] ? range[2] : range[1]
      for (bit = low; bit <= high; bit++) print unit, $1, name, bit
    } else {
      print unit, $1, name, "-"
    }
  }' "$ports" | sort -u)
budgeted=$(for unit in $units; do
  awk -v unit="$unit" '
    /^[[:space:]]*(#|$)/ { next }
    NF != 6 { print "unparsed " FILENAME ": " $0; next }
    $3 == "-" { print unit, $1, $2, "-"; next }
    { for (bit = $3; bit <= $4; bit++) print unit, $1, $2, bit }' "$folder/$unit.tcl"
done | sort -u)

! grep -q "^unparsed " <<< "$budgeted" || fail "$(grep -m 1 "^unparsed " <<< "$budgeted")"
missing=$(comm -23 <(echo "$wanted") <(echo "$budgeted"))
extra=$(comm -13 <(echo "$wanted") <(echo "$budgeted"))
if [ -n "$missing" ] || [ -n "$extra" ]; then
  # one line for each port, with its bit count
  report='{ key = $1 " " $2 " " $3; if (!(key in bits)) order[++count] = key; bits[key]++ }
    END { for (i = 1; i <= count; i++) print "budget check: " label " " order[i] ", " bits[order[i]] " bits" }'
  [ -z "$missing" ] || awk -v label="no budget for" "$report" <<< "$missing" >&2
  [ -z "$extra" ] || awk -v label="budget for a missing port" "$report" <<< "$extra" >&2
  fail "$(grep -c . <<< "$missing" || true) port bits without a budget, $(grep -c . <<< "$extra" || true) budget bits without a port"
fi
echo "port budgets cover $(grep -c . <<< "$wanted") bits of $(wc -w <<< "$units") units, RTL $sum"
