#!/bin/sh
# Run testbench tests and total their results
# usage: run_tests.sh BINARY LOG_DIR SEED TEST...
# TB_INIT_SEED sets the seed of the random initial state apart from the test's own seed
binary=$1
logs=$2
seed=$3
shift 3
mkdir -p "$logs"
total_pass=0
total_fail=0
: > "$logs/summary.txt"
for test in "$@"; do
  started=$(date +%s)
  echo "running $test (seed $seed, initial state seed ${TB_INIT_SEED:-$seed})"
  timeout "${TB_TIMEOUT:-900}" "$binary" +verilator+rand+reset+2 +verilator+seed+"${TB_INIT_SEED:-$seed}" \
    +test="$test" +seed="$seed" $TB_EXTRA > "$logs/$test.log" 2>&1
  status=$?
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$logs/$test.log" | tail -1)
  if [ -z "$line" ]; then
    echo "  $test: no result (exit $status), see $logs/$test.log" | tee -a "$logs/summary.txt"
    tail -5 "$logs/$test.log" | sed 's/^/    /'
    total_fail=$((total_fail + 1))
    continue
  fi
  passed=${line%% passed*}
  failed=${line#*passed, }
  failed=${failed%% failed}
  [ "$status" -ne 0 ] && [ "$failed" -eq 0 ] && failed=1
  echo "  $test: $line ($(($(date +%s) - started)) s)" | tee -a "$logs/summary.txt"
  total_pass=$((total_pass + passed))
  total_fail=$((total_fail + failed))
done
echo "$total_pass passed, $total_fail failed" | tee -a "$logs/summary.txt"
[ "$total_fail" -eq 0 ]
