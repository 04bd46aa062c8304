#!/usr/bin/env bash
# Run every unit proof under dv/formal and pass only if each one is proved
# Usage: dv/formal/run.sh [proof ...]; FORMAL_JOBS sets the parallelism, FORMAL_TIMEOUT the limit per proof
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
out="$root/build/formal"
mkdir -p "$out"
export TMPDIR=/tmp
limit=${FORMAL_TIMEOUT:-600}

# List the proofs, one line per sby file and task
list=()
for sby in dv/formal/*/*.sby; do
  name=$(basename "$sby" .sby)
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$name"; then continue; fi
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby" | grep -v '^\[' | awk '{ print $1 }' | grep -v '^$')
  if [ -z "$tasks" ]; then
    list+=("$sby:")
  else
    for task in $tasks; do list+=("$sby:$task"); done
  fi
done
if [ "${#list[@]}" -eq 0 ]; then
  echo "formal: no proof found"
  exit 1
fi

# Run one proof and print its line; only a PASS in prove mode counts
run_one() {
  sby=${1%%:*}
  task=${1#*:}
  name=$(basename "$sby" .sby)${task:+_$task}
  dir=$(dirname "$sby")
  start=$SECONDS
  # Give each task its own work folder: with a shared prefix, the tasks of one file share a status
  # database that each of them removes on start, and two tasks starting together fail
  (cd "$dir" && timeout "$limit" sby -f -d "$out/$name" "$(basename "$sby")" $task) \
    > "$out/$name.log" 2>&1
  rc=$?
  status=$(cat "$out/$name/status" 2>/dev/null | awk '{ print $1 }')
  seconds=$((SECONDS - start))
  engines=$(sed -n '/^\[engines\]/,/^\[/p' "$sby" | grep -v '^\[' | grep -v '^$')
  engine=$(printf '%s\n' "$engines" | sed -n "s/^$task: //p" | head -1)
  [ -n "$engine" ] || engine=$(printf '%s\n' "$engines" | grep -Ev '^[a-z_]+: ' | head -1)
  if [ "$rc" = 124 ]; then
    echo "formal: $name FAILED, undecided after ${limit} s"
    return 1
  fi
  if ! grep -Eq "^(${task:+$task: })?mode prove" "$sby"; then
    echo "formal: $name FAILED, not in prove mode"
    return 1
  fi
  if [ "$status" = PASS ]; then
    echo "formal: $name proved ($engine, ${seconds} s)"
    return 0
  fi
  echo "formal: $name FAILED, status ${status:-missing} after ${seconds} s, log in build/formal/$name.log"
  return 1
}
export -f run_one
export out limit

echo "formal: ${#list[@]} proofs, ${FORMAL_JOBS:-2} at a time"
printf '%s\n' "${list[@]}" | xargs -P "${FORMAL_JOBS:-2}" -I{} bash -c 'run_one "$1"' _ {} |
  tee "$out/summary.txt"
proved=$(grep -c " proved " "$out/summary.txt")
failed=$(grep -c " FAILED" "$out/summary.txt")
echo "$proved passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$proved" -eq "${#list[@]}" ]
