#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/ and fail unless each one passes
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

# Run each proof to its end, then judge it from the last status line of its log
shopt -s nullglob
proofs=("$repo"/formal/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: FAILED, no proofs under formal/"
  exit 1
fi
passed=0
failed=()
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  start=$SECONDS
  echo "formal: running $name"
  (cd "$repo/formal" && timeout "$limit" sby -f -d "$out/$name" "$(basename "$sby_file")" >"$out/$name.log" 2>&1)
  status=$(grep -o 'DONE ([A-Z]*' "$out/$name/logfile.txt" 2>/dev/null | tail -1 | sed 's/DONE (//')
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "formal: $name passed in $((SECONDS - start)) s"
  else
    failed+=("$name")
    echo "formal: $name FAILED (${status:-no result}) in $((SECONDS - start)) s, log $out/$name/logfile.txt"
    grep -E 'failed assertion|ERROR' "$out/$name/logfile.txt" 2>/dev/null | head -5 | sed 's/^/  /'
  fi
done

echo "formal: ${passed} passed, ${#failed[@]} failed"
[ ${#failed[@]} -eq 0 ]
