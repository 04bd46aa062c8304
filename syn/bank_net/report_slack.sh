#!/usr/bin/env bash
# Print the setup and hold slack of the latest stage of a bank network run
set -euo pipefail
work="$1"
variant="$2"
reports="$work/reports/asap7/alf_bank_net/$variant"

for stage in 6_finish 5_global_route 4_cts_final 3_detailed_place 2_floorplan_final; do
  report="$reports/$stage.rpt"
  if [ -f "$report" ] && grep -q "^worst slack max" "$report"; then
    setup=$(grep -m1 "^worst slack max" "$report" | awk '{print $4}')
    hold=$(awk '/report_checks -path_delay min$/ {found = 1} found && /slack \(/ {print $1; exit}' "$report")
    echo "synth-bank-net: $variant at $stage, period 1876 ps, setup slack $setup ps, hold slack ${hold:-unknown} ps"
    if [[ "$setup" == -* || "${hold:--}" == -* ]]; then
      echo "synth-bank-net: $variant fails timing"
      exit 1
    fi
    exit 0
  fi
done
echo "synth-bank-net: no timing report found in $reports"
exit 1
