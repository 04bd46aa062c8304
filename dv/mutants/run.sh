#!/usr/bin/env bash
# Run the mutants of the table side by side and sum up
# Usage: dv/mutants/run.sh [ID ...]; MUTANT_JOBS sets the parallelism
set -uo pipefail
cd "$(dirname "$0")/../.."
mkdir -p build/mutants
if [ $# -gt 0 ]; then ids=("$@"); else mapfile -t ids < <(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' dv/mutants/mutants.tsv); fi
waived=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' dv/mutants/waived.tsv 2>/dev/null)
known=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' dv/mutants/survivors.tsv 2>/dev/null)
echo "mutants: running ${#ids[@]} on ${MUTANT_JOBS:-$(nproc)} jobs"
start=$SECONDS

# Run the longest tests first, so that the last jobs to start are short. Survivors run their whole
# test, so they go before the rest.
order() {
  local id test rank
  for id in "$@"; do
    test=$(awk -F'\t' -v id="$id" '$1 == id { print $6 }' dv/mutants/mutants.tsv)
    case "$test" in
      *engine-test-32 | *sched-test) rank=1 ;;
      *engine-test | *harq-test | *host-test) rank=2 ;;
      *lane-test | *enc-test | *rate-rec-test) rank=3 ;;
      *) rank=4 ;;
    esac
    if printf '%s\n' "$waived" "$known" | grep -qx "$id"; then rank=0; fi
    echo "$rank $id"
  done | sort -s -k1,1n | cut -d' ' -f2
}

order "${ids[@]}" | xargs -P "${MUTANT_JOBS:-$(nproc)}" -I{} sh -c \
  'dv/mutants/run_one.sh {} > build/mutants/{}.result 2>&1; echo "$?" > build/mutants/{}.status; tail -1 build/mutants/{}.result'

# Summarize: a kill passes, a survivor fails unless it is waived as equivalent or listed in the
# known issues, and a listed survivor that is now killed fails until its listing is removed
killed=0
failed=0
listed=0
for id in "${ids[@]}"; do
  status=$(cat "build/mutants/$id.status")
  if printf '%s\n' "$known" | grep -qx "$id"; then
    if [ "$status" = 1 ]; then
      listed=$((listed + 1))
      echo "mutant $id: survives, listed in the known issues"
    else
      failed=$((failed + 1))
      echo "mutant $id: listed as a survivor but ended with status $status, update the list"
    fi
  elif [ "$status" = 0 ]; then
    killed=$((killed + 1))
    rm -rf "build/mutants/$id"
  elif printf '%s\n' "$waived" | grep -qx "$id"; then
    echo "mutant $id: waived"
  else
    failed=$((failed + 1))
  fi
done
echo "mutants: $killed killed of ${#ids[@]}, $listed known survivors, in $((SECONDS - start)) s"
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]
