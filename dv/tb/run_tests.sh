#!/bin/sh
# Run testbench tests and total their results
# usage: run_tests.sh BINARY LOG_DIR SEED TEST...
# TB_INIT_SEED sets the seed of the random initial state apart from the test's own seed.
# TB_PARALLEL tests run side by side (3 unless set), each with its own log.
# TB_COV_DIR receives the coverage data of each run, named by its log folder and test.

# Run one test and leave its result line beside its log
if [ "$1" = "--one" ]; then
  binary=$2
  logs=$3
  seed=$4
  test=$5
  started=$(date +%s)
  echo "running $test (seed $seed, initial state seed ${TB_INIT_SEED:-$seed})"
  coverage=""
  if [ -n "$TB_COV_DIR" ]; then
    mkdir -p "$TB_COV_DIR"
    coverage="+verilator+coverage+file+$TB_COV_DIR/$(basename "$logs")-$test.dat"
  fi
  timeout "${TB_TIMEOUT:-900}" "$binary" +verilator+rand+reset+2 +verilator+seed+"${TB_INIT_SEED:-$seed}" \
    +test="$test" +seed="$seed" $coverage $TB_EXTRA > "$logs/$test.log" 2>&1
  status=$?
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$logs/$test.log" | tail -1)
  if [ -z "$line" ]; then
    result="  $test: no result (exit $status), see $logs/$test.log"
  else
    failed=${line#*passed, }
    failed=${failed%% failed}
    [ "$status" -ne 0 ] && [ "$failed" -eq 0 ] && line="${line%, 0 failed}, 1 failed (exit $status)"
    result="  $test: $line ($(($(date +%s) - started)) s)"
    # A failure listed in the known issues is reported without failing the run only with exactly
    # its listed count of failed checks, so a regression that fails one more check is seen, and a
    # listed test that passes fails until its listing is removed
    listed=$(awk -F'\t' -v t="$test" '$1 == t { print $2 }' "$(dirname "$0")/known_failures.tsv" 2>/dev/null)
    if [ -n "$listed" ]; then
      reason=$(awk -F'\t' -v t="$test" '$1 == t { print $3 }' "$(dirname "$0")/known_failures.tsv")
      if [ "$status" -eq 0 ] && [ "$failed" = "$listed" ]; then
        result="  $test: ${line%%,*}, 0 failed, known failure with its listed $failed failed checks ($reason)"
      else
        result="  $test: 0 passed, 1 failed, listed as a known failure with $listed failed checks but ended with $line"
      fi
    fi
  fi
  echo "$result" > "$logs/$test.result"
  echo "$result"
  [ -z "${line##*passed, 0 failed*}" ] || tail -5 "$logs/$test.log" | sed 's/^/    /'
  exit 0
fi

binary=$1
logs=$2
seed=$3
shift 3
mkdir -p "$logs"
: > "$logs/summary.txt"
for test in "$@"; do rm -f "$logs/$test.result"; done

# Start the tests a few at a time
printf '%s\n' "$@" | xargs -P "${TB_PARALLEL:-3}" -I{} sh "$0" --one "$binary" "$logs" "$seed" {}

# Total in the order given; a test without a result counts as one failure
total_pass=0
total_fail=0
for test in "$@"; do
  result=$(cat "$logs/$test.result" 2>/dev/null || echo "  $test: no result, see $logs/$test.log")
  echo "$result" >> "$logs/summary.txt"
  counts=$(echo "$result" | sed -n 's/^.*: \([0-9]*\) passed, \([0-9]*\) failed.*$/\1 \2/p')
  if [ -z "$counts" ]; then
    total_fail=$((total_fail + 1))
  else
    total_pass=$((total_pass + ${counts% *}))
    total_fail=$((total_fail + ${counts#* }))
  fi
done
echo "$total_pass passed, $total_fail failed" | tee -a "$logs/summary.txt"
[ "$total_fail" -eq 0 ]
