#!/usr/bin/env bash
# Runs every line of a regression list in parallel and prints one summary line.
# List lines: [bench] test seed. The bench defaults to tb (the top level).
# TB_DIR selects the top-level build and LOGS the log folder. A test that
# cannot apply to its build prints TEST SKIPPED. It counts as a skip only
# when SKIP_OK is 1 (the reduced build), and as a failure otherwise.
set -u
list=$1
known=${2:-/dev/null}
logs=${LOGS:-build/logs}
export TB_DIR=${TB_DIR:-build/tb}
mkdir -p "$logs"

run_one() {
  local bench=$1 test=$2 seed=$3 logs=$4
  local bin="build/$bench/tb_${bench#unit_}"
  [ "$bench" = tb ] && bin=$TB_DIR/tb_top
  local log="$logs/${bench}_${test}_${seed}.log"
  if [ ! -x "$bin" ]; then
    echo "FAIL $bench $test $seed (no binary $bin)"
    return
  fi
  timeout 300 "$bin" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"${log%.log}.dat" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED $test" "$log" && ! grep -q "^TEST FAILED" "$log"; then
    echo "PASS $bench $test $seed"
  elif [ $rc -eq 0 ] && grep -q "^TEST SKIPPED $test" "$log" && ! grep -q "^TEST FAILED\|^TEST PASSED" "$log"; then
    echo "SKIP $bench $test $seed ($(sed -n "s/^TEST SKIPPED [^:]*: //p" "$log" | head -1))"
  else
    echo "FAIL $bench $test $seed (exit $rc, $log)"
  fi
}
export -f run_one

results=$(grep -v '^\s*#' "$list" | grep -v '^\s*$' | awk '{ if (NF == 2) print "tb", $1, $2; else print $1, $2, $3 }' |
  xargs -P "${TEST_JOBS:-$(nproc)}" -L 1 bash -c 'run_one "$0" "$1" "$2" '"$logs")
echo "$results" | sort

passed=0
skipped=0
failed=0
knownfail=0
while read -r verdict bench test seed _; do
  [ -z "$verdict" ] && continue
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif [ "$verdict" = SKIP ] && [ "${SKIP_OK:-0}" = 1 ]; then
    skipped=$((skipped + 1))
  elif grep -qE "^$bench +$test +$seed( |$)" "$known" 2>/dev/null; then
    knownfail=$((knownfail + 1))
  else
    failed=$((failed + 1))
  fi
done <<< "$results"

grep -h "write throughput\|ReadOnce gain\|apply time\|snoop response" "$logs"/*.log 2>/dev/null | sort -u
echo "known failures (listed in the known issues): $knownfail"
echo "$passed passed, $skipped skipped, $failed failed"
[ "$failed" -eq 0 ]
