#!/usr/bin/env bash
# Run top-level tests several at a time
# Usage: run_top.sh BINARY LOG_DIR ONNX_FILE COVERAGE JOBS ENTRY... (entry is name:seed[:onnx])
set -uo pipefail

bin=$1 logs=$2 onnx=$3 coverage=$4 jobs=$5
shift 5
mkdir -p "$logs"

# Run one test and leave its verdict in a file beside its log
run_one() {
  local entry=$1 name seed rest extra log
  name=${entry%%:*}
  rest=${entry#*:}
  seed=${rest%%:*}
  extra=()
  case $entry in *:onnx) extra+=("+ONNX_DUMP=$onnx") ;; esac
  [ "$coverage" = 1 ] && extra+=("+verilator+coverage+file+$logs/$name-$seed.dat")
  log=$logs/$name-$seed.log
  # shellcheck disable=SC2086
  if "$bin" +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    "${extra[@]}" ${TOP_PLUSARGS:-} >"$log" 2>&1 && grep -q "^TEST $name PASSED" "$log" &&
    ! grep -q "%Error" "$log"; then
    echo "  $name seed $seed passed"
    echo pass >"$log.verdict"
  else
    echo "  $name seed $seed FAILED, log $log"
    grep -m 5 -E "ERROR|%Error|watchdog" "$log" | sed 's/^/    /'
    echo fail >"$log.verdict"
  fi
}

# Start the tests, at most JOBS at once
for entry in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  name=${entry%%:*}
  rest=${entry#*:}
  rm -f "$logs/$name-${rest%%:*}.log.verdict"
  echo "running $name seed ${rest%%:*}"
  run_one "$entry" &
done
wait

# Count the verdicts; a test without one failed
pass=0
fail=0
failed=""
for entry in "$@"; do
  name=${entry%%:*}
  rest=${entry#*:}
  seed=${rest%%:*}
  if [ "$(cat "$logs/$name-$seed.log.verdict" 2>/dev/null)" = pass ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    failed="$failed $name:$seed"
  fi
done
echo "$pass passed, $fail failed"
if [ $fail -ne 0 ]; then
  echo "failing:$failed"
  exit 1
fi
