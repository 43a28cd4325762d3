#!/usr/bin/env bash
# Synthesize and time every unit and the whole top
set -uo pipefail

out=${1:?output folder}
jobs=${SYNTH_JOBS:-1}
syn_dir=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

# Run one top in the background, at most $jobs at once, keeping its exit code
launch() {
  local top=$1 children=$2
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  rm -f "$out/$top.rc"
  (
    CHILDREN=$children REPAIR=${3:-1} bash "$syn_dir/synth.sh" "$top" "$out/$top" 2>&1 |
      tee "$out/$top.log"
    echo "${PIPESTATUS[0]}" >"$out/$top.rc"
  ) &
}

# Check that every top of a stage finished and met timing
finish() {
  local top failed=0
  wait
  for top in "$@"; do
    if [ "$(cat "$out/$top.rc" 2>/dev/null)" != 0 ]; then
      echo "synth_all: $top FAILED, see $out/$top.log"
      failed=1
    fi
  done
  return $failed
}

status=0
units="ud_ingress ud_sched ud_cmp ud_leafvec ud_score ud_decide ud_egress ud_regs"

# Synthesize the repeated children on their own
echo "synth_all: children, $jobs at a time"
launch ud_sched_tenant ""
launch ud_cmp_bank ""
finish ud_sched_tenant ud_cmp_bank || status=1

# Synthesize every unit whole, linking the children
echo "synth_all: units"
for unit in $units; do
  case $unit in
    ud_sched) launch $unit "ud_sched_tenant=$out/ud_sched_tenant" ;;
    ud_cmp) launch $unit "ud_cmp_bank=$out/ud_cmp_bank" ;;
    *) launch $unit "" ;;
  esac
done
finish $units || status=1

# Time the whole top on the repaired unit netlists, one corner a run to halve
# the memory. OpenROAD cannot link a black box, so the top's own few gates are
# not repaired.
echo "synth_all: whole top"
children=""
for unit in $units; do
  children+=" $unit=$out/$unit"
done
STA_SPLIT=1 launch ud_top "$children" link
finish ud_top || status=1

# Collect the summaries
echo "synth_all: results"
for top in ud_sched_tenant ud_cmp_bank $units ud_top; do
  if [ -s "$out/$top/summary.txt" ]; then
    cat "$out/$top/summary.txt"
  else
    echo "$top no summary"
    status=1
  fi
done
exit $status
