#!/usr/bin/env bash
# Top synthesis on ASAP7 and timing between its units
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/synth/top
cores=${NUM_CORES:-3}
config=$root/syn/top/config.mk
results=$work/results/asap7/alf_top/base
reports=$work/reports/asap7/alf_top/base

if [ -z "${FLOW_HOME:-}" ]; then
  echo "synth-top: FLOW_HOME is not set"
  exit 1
fi
mkdir -p "$work"

# Synthesize the top with the stock flow
echo "synth-top: synthesis started $(date +%T)"
start=$SECONDS
if ! TMPDIR=/tmp make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" NUM_CORES="$cores" \
  "$results/1_2_yosys.v" > "$work/flow.log" 2>&1; then
  echo "synth-top: synthesis FAILED after $((SECONDS - start)) s, log in $work/flow.log"
  exit 1
fi
echo "synth-top: synthesis finished in $((SECONDS - start)) s"

# Time the netlist at the slow corner with OpenSTA
libs=$(make -s -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" print-WC_LIB_FILES |
  sed -n 's/^WC_LIB_FILES: //p')
if [ -z "$libs" ]; then
  echo "synth-top: no slow-corner libraries from the flow"
  exit 1
fi
echo "synth-top: timing started $(date +%T)"
report=$reports/alf_top_timing.rpt
rm -f "$report"
ALF_LIBS="$libs" ALF_NETLIST="$results/1_2_yosys.v" ALF_TOP=alf_top ALF_SDC="$root/syn/top/constraint.sdc" \
  ALF_REPORT="$report" sta -no_init -no_splash -exit "$root/syn/top/timing.tcl" > "$work/sta.log" 2>&1
grep '^timing:' "$work/sta.log"

# Summarize cells, area and the worst path between units
cells=$(awk '/ cells$/ {n = $1} END {print n}' "$reports/synth_stat.txt" 2>/dev/null)
area=$(awk '/Chip area for top module/ {print $NF}' "$reports/synth_stat.txt" 2>/dev/null)
slack=$(awk '/^worst_between_units:/ {print $2}' "$report" 2>/dev/null)
release=$(awk '/^worst_reset_release:/ {print $2}' "$report" 2>/dev/null)
echo "synth-top: cells ${cells:-missing}, area ${area:-missing} um2, worst slack between units ${slack:-missing} ps"
echo "synth-top: worst recovery slack from the synchronizer to the reset stages ${release:-missing} ps"
grep '^pair:' "$report" 2>/dev/null | head -20
for figure in "$cells" "$slack" "$release"; do
  if [ -z "$figure" ] || [ "$figure" = none ]; then
    echo "synth-top: a figure is missing, see $work/sta.log"
    exit 1
  fi
done
if [[ $slack == -* || $release == -* ]]; then
  echo "synth-top: negative slack between units or at the reset stages"
  exit 1
fi
