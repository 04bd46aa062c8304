#!/usr/bin/env bash
# Unit layout on ASAP7 through detailed route and the final report
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
units=("$@")
cores=${NUM_CORES:-$(nproc)}

if [ -z "${FLOW_HOME:-}" ]; then
  echo "pnr: FLOW_HOME is not set"
  exit 1
fi

# Lay out each unit in turn, because one routed unit can take most of the memory
for unit in "${units[@]}"; do
  work=$root/build/pnr/$unit
  mkdir -p "$work"
  echo "pnr: $unit started $(date +%T)"
  start=$SECONDS
  if TMPDIR=/tmp make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    UNIT="$unit" NUM_CORES="$cores" finish > "$work/flow.log" 2>&1; then
    echo "pnr: $unit finished in $((SECONDS - start)) s"
  else
    echo "pnr: $unit FAILED after $((SECONDS - start)) s, log in $work/flow.log"
  fi
done

# Summarize every unit; a missing figure fails
status=0
printf '%-14s %10s %12s %10s %9s %10s %6s %6s\n' unit setup_wns setup_tns hold_wns cells area_um2 util drc
for unit in "${units[@]}"; do
  nick=alf_$unit
  report=$root/build/pnr/$unit/reports/asap7/$nick/base/alf_pnr.rpt
  route_log=$root/build/pnr/$unit/logs/asap7/$nick/base/5_2_route.log
  value() { awk -v key="$1:" '$1 == key {print $2}' "$report" 2>/dev/null; }
  wns=$(value setup_wns_ps)
  tns=$(value setup_tns_ps)
  hold=$(value hold_wns_ps)
  cells=$(value cells)
  area=$(value area_um2)
  util=$(value utilization_pct)
  drc=$(awk '/Number of violations =/ {n = $NF} END {print n}' "$route_log" 2>/dev/null | tr -d '.')
  printf '%-14s %10s %12s %10s %9s %10s %6s %6s\n' "$unit" "${wns:-missing}" "${tns:-missing}" \
    "${hold:-missing}" "${cells:-missing}" "${area:-missing}" "${util:-missing}" "${drc:-missing}"
  for field in "$wns" "$tns" "$hold" "$cells" "$area" "$util" "$drc"; do
    [ -n "$field" ] || status=1
  done
  if [[ ${wns:--} == -* || ${tns:--} == -* || ${hold:--} == -* || ${drc:-1} != 0 ]]; then
    status=1
  fi
done

if [ $status -ne 0 ]; then
  echo "pnr: a unit is missing a figure, has negative slack or has DRC violations"
fi
exit $status
