#!/usr/bin/env bash
# Lay out the units at the layout size, a few at a time, then check the reports
set -uo pipefail

work=${1:?work folder}
jobs=${2:?flows at once}
cores=${3:?cores per flow}
shift 3
units=("$@")
syn_dir=$(cd "$(dirname "$0")" && pwd)
test -n "${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
mkdir -p "$work"
work=$(cd "$work" && pwd)

# Run the whole flow on one unit and leave its verdict beside its log
run_one() {
  local unit=$1
  local start=$SECONDS
  echo "pnr: $unit started, log $work/$unit.log"
  if (cd "$work" && /usr/bin/time -v -o "$unit.time" make --no-print-directory \
    -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$syn_dir/config.mk" UD_UNIT="$unit" \
    NUM_CORES="$cores" >"$unit.log" 2>&1); then
    echo "pnr: $unit flow finished in $(((SECONDS - start) / 60)) min"
    echo pass >"$work/$unit.status"
  else
    echo "pnr: $unit flow FAILED after $(((SECONDS - start) / 60)) min, log $work/$unit.log"
    tail -5 "$work/$unit.log" | sed 's/^/    /'
    echo fail >"$work/$unit.status"
  fi
}

# Start the largest units first, at most jobs at once
for unit in "${units[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  rm -f "$work/$unit.status"
  run_one "$unit" &
done
wait

python3 "$syn_dir/pnr_check.py" "$work" "${units[@]}"
