#!/usr/bin/env bash
# Prove a mutant equivalent to the design with eqy, once for each parameter set of its proof
# Usage: dv/mutants/prove.sh ID; the proof is dv/mutants/equiv/ID.eqy with its sets in ID.params,
# one line of parameters each, or "default" for the parameter defaults; EQY_TIMEOUT sets the
# limit of each eqy run in seconds (1800 by default)
set -uo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
root=$(pwd)
proof=dv/mutants/equiv/$id.eqy
[ -f "$proof" ] && [ -f "dv/mutants/equiv/$id.params" ] || { echo "prove $id: no proof"; exit 2; }
work=build/equiv/$id
dv/mutants/apply.sh "$id" "$work/gate" || exit $?

# Run eqy on each parameter set; any set that is not proven fails the proof
failed=0
set_number=0
while read -r params; do
  [ -n "$params" ] || continue
  set_number=$((set_number + 1))
  echo "prove $id: set $set_number ($params)"
  [ "$params" = default ] && params=
  sed -e "s|@ROOT@|$root|g" -e "s|@GATE@|$root/$work/gate|g" -e "s|@PARAMS@|$params|g" "$proof" \
    > "$work/set$set_number.eqy"
  if (cd "$work" && TMPDIR=/tmp timeout "${EQY_TIMEOUT:-1800}" eqy -f -j 2 "set$set_number.eqy" > "set$set_number.log" 2>&1) &&
    grep -q 'Successfully proved designs equivalent' "$work/set$set_number.log"; then
    echo "prove $id: set $set_number proven"
  else
    tail -20 "$work/set$set_number.log"
    echo "prove $id: set $set_number NOT proven"
    failed=$((failed + 1))
  fi
done < "dv/mutants/equiv/$id.params"
[ "$set_number" -gt 0 ] && [ "$failed" -eq 0 ]
