#!/usr/bin/env bash
# Run one mutant of the table on a copy of the design against its test
# Usage: dv/mutants/run_one.sh ID
set -uo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
root=$(pwd)
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "mutant $id: not in the table"; exit 2; }
IFS=$'\t' read -r _ _ _ _ _ test <<< "$row"

# Copy the sources and apply the one-line fault
copy=build/mutants/$id
dv/mutants/apply.sh "$id" "$copy" || exit $?

# Build exactly as make test does, so that ccache supplies every object but those of the changed
# line, and stop the testbench at its first failed check
mk=${test%%:*}
target=${test##*:}
limit=${MUTANT_TIMEOUT:-1800}
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
start=$SECONDS
(cd "$copy" && exec setsid make --no-print-directory -f "$mk" "$target" SIM_ARGS=+stop_on_fail \
  > mutant.log 2>&1) &
pid=$!

# Only a test verdict kills: a failed check, a fired assertion or the cycle watchdog.
# The test is ended at the first of them, so later seeds and configurations are not run.
kill_re='(^|: )[0-9]+ passed, [1-9][0-9]* failed|Assertion failed|watchdog: no end after'
verdict=
while kill -0 "$pid" 2> /dev/null; do
  if grep -Eq "$kill_re" "$copy/mutant.log"; then
    verdict=killed
    break
  fi
  if [ $((SECONDS - start)) -ge "$limit" ]; then
    verdict=timeout
    break
  fi
  sleep 1
done
if [ -n "$verdict" ]; then
  kill -TERM -- "-$pid" 2> /dev/null
  wait "$pid" 2> /dev/null
  status=124
else
  wait "$pid"
  status=$?
fi
echo "mutant $id: ran $((SECONDS - start)) s"

# Drop the copy's build output once the verdict is known: a few hundred megabytes per row, and
# ninety rows left in place fill a small disk before the last ones build. The log and the
# changed sources stay for a look at a survivor.
rm -rf "$copy/build"

if [ "$verdict" = killed ] || grep -Eq "$kill_re" "$copy/mutant.log"; then
  echo "mutant $id: killed"
  exit 0
elif [ "$verdict" != timeout ] && [ "$status" -eq 0 ]; then
  echo "mutant $id: survived"
  exit 1
fi
echo "mutant $id: no verdict (build error or time-out, exit $status)"
exit 4
