#!/usr/bin/env bash
# Run top-level tests several at a time
# Usage: run_top.sh BINARY LOG_DIR ONNX_FILE COVERAGE JOBS ENTRY... (entry is name:seed[:onnx])
# Entries listed in TOP_PLAIN_RUNS run on TOP_PLAIN_BIN, the model without coverage
set -uo pipefail

bin=$1 logs=$2 onnx=$3 coverage=$4 jobs=$5
shift 5
mkdir -p "$logs"

# Pick the model of one entry
model_of() {
  case " ${TOP_PLAIN_RUNS:-} " in
    *" $1 "*) echo "$TOP_PLAIN_BIN" ;;
    *) echo "$bin" ;;
  esac
}

# Run one test and leave its verdict in a file beside its log
run_one() {
  local entry=$1 name seed rest extra log model
  name=${entry%%:*}
  rest=${entry#*:}
  seed=${rest%%:*}
  model=$(model_of "$entry")
  extra=()
  case $entry in *:onnx) extra+=("+ONNX_DUMP=$onnx") ;; esac
  [ "$model" = "$bin" ] && [ "$coverage" = 1 ] && extra+=("+verilator+coverage+file+$logs/$name-$seed.dat")
  log=$logs/$name-$seed.log
  # shellcheck disable=SC2086
  if "$model" +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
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

# Take a passed test's results from the TOP_REUSE folder when they are newer than the model
reuse_one() {
  local name=$1 seed=$2 from=${TOP_REUSE:-} model
  model=$(model_of "$name:$seed")
  [ -n "$from" ] && [ "$(realpath -m "$from")" != "$(realpath -m "$logs")" ] || return 1
  [ "$(cat "$from/$name-$seed.log.verdict" 2>/dev/null)" = pass ] || return 1
  for file in "$from/$name-$seed.log" "$from/$name-$seed.log.verdict"; do
    [ "$file" -nt "$model" ] || return 1
  done
  if [ "$model" = "$bin" ] && [ "$coverage" = 1 ]; then
    [ "$from/$name-$seed.dat" -nt "$model" ] || return 1
    cp "$from/$name-$seed.dat" "$logs/"
  fi
  cp "$from/$name-$seed.log" "$from/$name-$seed.log.verdict" "$logs/"
  echo "  $name seed $seed passed, results reused from $from"
}

# Put the tests named in TOP_FIRST ahead of the others
order=()
for entry in "$@"; do
  case " ${TOP_FIRST:-} " in *" ${entry%%:*} "*) order+=("$entry") ;; esac
done
for entry in "$@"; do
  case " ${TOP_FIRST:-} " in *" ${entry%%:*} "*) ;; *) order+=("$entry") ;; esac
done

# Start the tests, at most JOBS at once
for entry in "${order[@]}"; do
  name=${entry%%:*}
  rest=${entry#*:}
  rm -f "$logs/$name-${rest%%:*}.log.verdict"
  case $entry in *:onnx) ;; *) reuse_one "$name" "${rest%%:*}" && continue ;; esac
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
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
