#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/ and fail unless each one passes or is a listed known issue
set -uo pipefail

out=${1:?output folder}
limit=${2:-900}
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

# Run each proof to its end, then judge it from the last status line of its log
shopt -s nullglob
proofs=("$repo"/formal/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: FAILED, no proofs under formal/"
  exit 1
fi
passed=0
listed=0
failed=()
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  start=$SECONDS
  echo "formal: running $name"
  (cd "$repo/formal" && timeout "$limit" sby -f -d "$out/$name" "$(basename "$sby_file")" >"$out/$name.log" 2>&1)
  status=$(grep -o 'DONE ([A-Z]*' "$out/$name/logfile.txt" 2>/dev/null | tail -1 | sed 's/DONE (//')
  reason=$(awk -v name="$name" '$1 == name { $1 = ""; print substr($0, 2) }' "$known")

  # A listed proof counts as known only while the reason names every property that failed
  named=0
  unnamed=0
  for property in $(grep -o 'failed assertion [^ ]*' "$out/$name/logfile.txt" 2>/dev/null | sed 's/.*\.//'); do
    case "$reason" in
      *"$property"*) named=$((named + 1)) ;;
      *) unnamed=1 ;;
    esac
  done
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "formal: $name passed in $((SECONDS - start)) s"
    [ -n "$reason" ] && echo "formal: $name passes but is still listed as a known issue"
  elif [ "$status" = FAIL ] && [ -n "$reason" ] && [ $named -gt 0 ] && [ $unnamed -eq 0 ]; then
    listed=$((listed + 1))
    echo "formal: $name failed in $((SECONDS - start)) s, a known issue: $reason"
    grep -E 'failed assertion' "$out/$name/logfile.txt" | head -5 | sed 's/^/  /'
  else
    failed+=("$name")
    echo "formal: $name FAILED (${status:-no result}) in $((SECONDS - start)) s, log $out/$name/logfile.txt"
    grep -E 'failed assertion|ERROR' "$out/$name/logfile.txt" 2>/dev/null | head -5 | sed 's/^/  /'
  fi
done

echo "formal: ${passed} passed, ${listed} known issues, ${#failed[@]} failed"
[ ${#failed[@]} -eq 0 ]
