#!/usr/bin/env bash
# Source files of one unit: the unit's own file, every rtl/ file of a module
# it names, transitively, and rtl/imd_pkg.sv. A module named in a comment is
# taken too, which can only cause a needless rebuild.
set -euo pipefail
unit=$1
[ -f "rtl/$unit.sv" ] || { echo "sources.sh: no rtl/$unit.sv" >&2; exit 1; }
declare -A seen=([imd_pkg]=1 [$unit]=1)
queue=("$unit")
while [ ${#queue[@]} -gt 0 ]; do
  module=${queue[0]}
  queue=("${queue[@]:1}")
  for name in $(grep -oE '\bimd_[a-z0-9_]+\b' "rtl/$module.sv" | sort -u); do
    if [ -f "rtl/$name.sv" ] && [ -z "${seen[$name]:-}" ]; then
      seen[$name]=1
      queue+=("$name")
    fi
  done
done
printf 'rtl/%s.sv\n' "${!seen[@]}" | sort
