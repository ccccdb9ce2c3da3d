#!/usr/bin/env bash
# Checksum of the block's RTL: rtl/imd.f and every file it lists, by content
# and name. A port budget file carries the checksum of the RTL it was
# measured on.
set -euo pipefail
cd "$(dirname "$0")/../.."
mapfile -t files < rtl/imd.f
[ ${#files[@]} -gt 0 ] || { echo "rtl_sum.sh: rtl/imd.f lists no file" >&2; exit 1; }
sha256sum rtl/imd.f "${files[@]}" | sha256sum | cut -d' ' -f1
