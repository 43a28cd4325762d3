#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/ and fail unless each one passes or is a listed known issue
set -uo pipefail

out=${1:?output folder}
limit=${2:-900}
jobs=${3:-1}
repo=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
export TMPDIR=/tmp TERM=${TERM:-xterm}

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: FAILED, $tool is not on PATH"
    exit 1
  fi
done

# A proof listed as a known issue must still end in a counterexample, and never in an error
known=$repo/dv/known_issues.txt
if [ ! -f "$known" ]; then
  echo "formal: FAILED, $known is missing"
  exit 1
fi

shopt -s nullglob
proofs=("$repo"/formal/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: FAILED, no proofs under formal/"
  exit 1
fi

# Put the proofs named in FORMAL_FIRST ahead of the others
order=()
for name in ${FORMAL_FIRST:-}; do
  [ -f "$repo/formal/$name.sby" ] && order+=("$repo/formal/$name.sby")
done
for sby_file in "${proofs[@]}"; do
  case " ${FORMAL_FIRST:-} " in *" $(basename "$sby_file" .sby) "*) ;; *) order+=("$sby_file") ;; esac
done

# Run one proof to its end, then judge it from the last status line of its log
run_one() {
  local sby_file=$1 name status reason named=0 unnamed=0 property seconds
  name=$(basename "$sby_file" .sby)
  rm -f "$out/$name.verdict"
  seconds=$( { TIMEFORMAT='%0R s, cpu %0U+%0S s'; time (cd "$repo/formal" &&
    timeout "$limit" sby -f -d "$out/$name" "$(basename "$sby_file")" >"$out/$name.log" 2>&1); } 2>&1)
  status=$(grep -o 'DONE ([A-Z]*' "$out/$name/logfile.txt" 2>/dev/null | tail -1 | sed 's/DONE (//')
  reason=$(awk -v name="$name" '$1 == name { $1 = ""; print substr($0, 2) }' "$known")

  # A listed proof counts as known only while the reason names every property that failed
  for property in $(grep -o 'failed assertion [^ ]*' "$out/$name/logfile.txt" 2>/dev/null | sed 's/.*\.//'); do
    case "$reason" in
      *"$property"*) named=$((named + 1)) ;;
      *) unnamed=1 ;;
    esac
  done
  if [ "$status" = PASS ]; then
    echo "formal: $name passed in $seconds"
    [ -n "$reason" ] && echo "formal: $name passes but is still listed as a known issue"
    echo pass >"$out/$name.verdict"
  elif [ "$status" = FAIL ] && [ -n "$reason" ] && [ $named -gt 0 ] && [ $unnamed -eq 0 ]; then
    echo "formal: $name failed in $seconds, a known issue: $reason"
    echo known >"$out/$name.verdict"
  else
    echo "formal: $name FAILED (${status:-no result}) in $seconds, log $out/$name/logfile.txt"
    echo fail >"$out/$name.verdict"
  fi
  grep -E 'failed assertion|ERROR' "$out/$name/logfile.txt" 2>/dev/null | head -5 | sed 's/^/  /'
}

# Start the proofs, at most JOBS at once and one per FORMAL_GIB of available memory
per_job=${FORMAL_GIB:-2}
for sby_file in "${order[@]}"; do
  while :; do
    running=$(jobs -rp | wc -l)
    free=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
    [ "$running" -eq 0 ] && break
    [ "$running" -lt "$jobs" ] && [ "$free" -ge "$per_job" ] && break
    wait -n
  done
  echo "formal: running $(basename "$sby_file" .sby)"
  run_one "$sby_file" &
done
wait

# Count the verdicts; a proof without one failed
passed=0
listed=0
failed=()
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  case $(cat "$out/$name.verdict" 2>/dev/null) in
    pass) passed=$((passed + 1)) ;;
    known) listed=$((listed + 1)) ;;
    *) failed+=("$name") ;;
  esac
done
echo "formal: ${passed} passed, ${listed} known issues, ${#failed[@]} failed${failed:+: ${failed[*]}}"
[ ${#failed[@]} -eq 0 ]
