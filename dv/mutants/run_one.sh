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

# Link the Verilator runtime objects of an earlier mutant of the same test, as they never change
mk=${test%%:*}
target=${test##*:}
limit=${MUTANT_TIMEOUT:-1800}
key=$(cat "$mk" dv/mutants/cxx_light.sh <(verilator --version) | md5sum | cut -c1-12)
runtime=$root/build/mutants/runtime/$target-$key
reuse=()
if [ -d "$runtime" ]; then
  reuse=(VK_GLOBAL_OBJS= "LOADLIBES=$(echo "$runtime"/*.o)")
fi

# Build with light C++ optimization and without coverage counters, and stop the testbench at its
# first failed check
start=$SECONDS
(cd "$copy" && exec setsid make --no-print-directory -f "$mk" "$target" \
  OBJCACHE="$root/dv/mutants/cxx_light.sh" COV_VFLAGS= SIM_ARGS=+stop_on_fail "${reuse[@]}" \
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

# Keep the runtime objects of the first complete build of this test
if [ ! -d "$runtime" ] && [ -n "$(find "$copy/build" -name "V*" -type f -perm -u+x 2> /dev/null)" ]; then
  mkdir -p "$runtime.$id"
  find "$copy/build" -name 'verilated*.o' -exec cp -n {} "$runtime.$id/" \;
  if ls "$runtime.$id"/*.o > /dev/null 2>&1; then
    mv -T "$runtime.$id" "$runtime" 2> /dev/null || rm -rf "$runtime.$id"
  else
    rm -rf "$runtime.$id"
  fi
fi

if [ "$verdict" = killed ] || grep -Eq "$kill_re" "$copy/mutant.log"; then
  echo "mutant $id: killed"
  exit 0
elif [ "$verdict" != timeout ] && [ "$status" -eq 0 ]; then
  echo "mutant $id: survived"
  exit 1
fi
echo "mutant $id: no verdict (build error or time-out, exit $status)"
exit 4
