#!/usr/bin/env bash
# Lint the shipped, reduced and layout builds
set -euo pipefail

out=${1:-build/lint}
top=${2:-ud_top}
rtl_list=${3:-rtl/ud.f}
mkdir -p "$out"
failed=0

# Check that every waiver carries a reason
echo "lint: checking waiver reasons in lint/"
if ! awk '
  FNR == 1 { previous = "" }
  /^[[:space:]]*lint_off/ && previous !~ /^[[:space:]]*\/\/[[:space:]]*[^[:space:]]/ {
    print "  " FILENAME ":" FNR ": lint_off without a reason comment on the line above"; bad = 1
  }
  { previous = $0 }
  END { exit bad }' lint/*.vlt; then
  failed=1
fi
if ! awk '
  /^[[:space:]]*(#|$)/ { next }
  $1 !~ /^-Wno-/ || NF < 3 {
    print "  " FILENAME ":" FNR ": expected -Wno-<name> followed by a reason"; bad = 1
  }
  END { exit bad }' lint/slang.txt; then
  failed=1
fi
slang_waivers=$(awk '/^[[:space:]]*(#|$)/ { next } { print $1 }' lint/slang.txt)

# Run both tools on every build at once
run() {
  local name=$1
  shift
  local start=$SECONDS
  local status=0
  "$@" >"$out/$name.log" 2>&1 || status=$?
  echo "$status" >"$out/$name.rc"
  echo $((SECONDS - start)) >"$out/$name.time"
}
for build in shipped reduced layout; do
  defines=()
  [ "$build" = reduced ] && defines=(UD_REDUCED)
  [ "$build" = layout ] && defines=(UD_LAYOUT)
  echo "lint: starting verilator --lint-only -Wall and slang -Wextra, $build build"
  run "verilator-$build" "${VERILATOR:-verilator}" --lint-only -Wall "${defines[@]/#/+define+}" \
    lint/*.vlt -f "$rtl_list" --top-module "$top" &
  # shellcheck disable=SC2086
  run "slang-$build" "${SLANG:-slang}" -Wextra $slang_waivers "${defines[@]/#/-D}" \
    -f "$rtl_list" --top "$top" &
done
wait

# Report each run
for name in verilator-shipped slang-shipped verilator-reduced slang-reduced verilator-layout slang-layout; do
  log=$out/$name.log
  pattern='^%'
  [ "${name%%-*}" = slang ] && pattern='warning:|error:'
  count=$(grep -c -E "$pattern" "$log" || true)
  if [ "$(cat "$out/$name.rc")" -eq 0 ] && [ "$count" -eq 0 ]; then
    echo "lint: $name clean ($(cat "$out/$name.time") s)"
  else
    echo "lint: $name FAILED ($(cat "$out/$name.time") s), $count messages in $log:"
    grep -E "$pattern" "$log" | head -30 | sed 's/^/    /' || true
    failed=1
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: clean on the shipped, reduced and layout builds"
