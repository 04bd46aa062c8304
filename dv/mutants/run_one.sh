#!/usr/bin/env bash
# Run one mutant of the table on a copy of the design against its test
# Usage: dv/mutants/run_one.sh ID
set -uo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
root=$(pwd)
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "mutant $id: not in the table"; exit 2; }
IFS=$'\t' read -r _ file line old new test <<< "$row"

# Copy the tree and apply the one-line fault
copy=build/mutants/$id
rm -rf "$copy"
mkdir -p "$copy"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')

# Follow a line that moved when the text occurs exactly once
if [ "$current" != "$old" ]; then
  moved=$(WANT="$old" awk '{ text = $0; sub(/^[[:space:]]+/, "", text) } text == ENVIRON["WANT"] { print FNR }' "$copy/$file")
  if [ "$(printf '%s\n' "$moved" | grep -c .)" -ne 1 ]; then
    echo "mutant $id: line gone ($file:$line)"
    exit 3
  fi
  echo "mutant $id: line moved from $line to $moved"
  line=$moved
fi
indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
NEW_LINE="$indent$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
  "$copy/$file" > "$copy/$file.mut" && mv "$copy/$file.mut" "$copy/$file"

# Only a test verdict kills: a failed check, a fired assertion or the cycle watchdog
mk=${test%%:*}
target=${test##*:}
echo "mutant $id: $file:$line against $target"
(cd "$copy" && timeout 1800 make --no-print-directory -f "$mk" "$target" > mutant.log 2>&1)
status=$?
if grep -Eq '^[0-9]+ passed, [1-9][0-9]* failed|Assertion failed|[Ww]atchdog' "$copy/mutant.log"; then
  echo "mutant $id: killed"
  exit 0
elif [ "$status" -eq 0 ]; then
  echo "mutant $id: survived"
  exit 1
fi
echo "mutant $id: no verdict (build error or time-out, exit $status)"
exit 4
