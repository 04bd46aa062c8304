#!/usr/bin/env bash
# Copy the sources into a folder and apply one row of the mutant table
# Usage: dv/mutants/apply.sh ID FOLDER; prints the line that was changed
set -uo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
copy=${2:?folder}
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "mutant $id: not in the table"; exit 2; }
IFS=$'\t' read -r _ file line old new test <<< "$row"

# Copy the sources that the tests read
rm -rf "$copy"
mkdir -p "$copy"
tar -cf - Makefile rtl dv sw | tar -C "$copy" -xf -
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

# Replace the line, keeping its indent
indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
NEW_LINE="$indent$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
  "$copy/$file" > "$copy/$file.mut" && mv "$copy/$file.mut" "$copy/$file"
echo "mutant $id: $file:$line against ${test##*:}"
