#!/usr/bin/env bash
# Prints "<top> <file list>" for each lint and elab unit, from the units file given or the top.
set -euo pipefail

units="${1:-}"
if [[ -z "${units}" && -f rtl/units.txt ]]; then
  units=rtl/units.txt
elif [[ -z "${units}" && -f rtl/top/bt_l2.sv ]]; then
  [[ -f rtl/bt_l2.f ]] || { echo "units: rtl/top/bt_l2.sv exists but rtl/bt_l2.f does not" >&2; exit 1; }
  echo "bt_l2 rtl/bt_l2.f"
  exit 0
fi

units="${units:-rtl/units.txt}"
[[ -s "${units}" ]] || { echo "units: ${units} is missing or empty" >&2; exit 1; }
declare -A seen
while read -r top flist extra; do
  [[ -z "${top}" ]] && continue
  if [[ -z "${flist}" || -n "${extra}" ]]; then
    echo "units: cannot parse ${units} line '${top} ${flist} ${extra}'" >&2
    exit 1
  fi
  [[ -f "${flist}" ]] || { echo "units: missing file list ${flist}" >&2; exit 1; }
  [[ -z "${seen[${top}]:-}" ]] || { echo "units: ${top} listed twice" >&2; exit 1; }
  seen[${top}]=1
  echo "${top} ${flist}"
done < "${units}"
