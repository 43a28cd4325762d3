#!/usr/bin/env bash
# Synthesize one top and time it at the ASAP7 slow and fast corners
set -euo pipefail

top=${1:?top module}
out=${2:?output folder}
defines=${3:-}
syn_dir=$(cd "$(dirname "$0")" && pwd)
repo=$(dirname "$syn_dir")
lib_dir=$out/../lib
mkdir -p "$out" "$lib_dir"
export TMPDIR=/tmp TERM=${TERM:-xterm}

# Unpack the cell libraries once
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
wc_libs="" bc_libs=""
for group in AO_RVT_%_nldm_211120 INVBUF_RVT_%_nldm_220122 OA_RVT_%_nldm_211120 \
  SIMPLE_RVT_%_nldm_211120 SEQ_RVT_%_nldm_220123; do
  for corner in SS FF; do
    name=asap7sc7p5t_${group/\%/$corner}.lib
    if [ ! -s "$lib_dir/$name" ]; then
      if [ -f "$nldm/$name.gz" ]; then zcat "$nldm/$name.gz" >"$lib_dir/$name.tmp"; else cp "$nldm/$name" "$lib_dir/$name.tmp"; fi
      mv "$lib_dir/$name.tmp" "$lib_dir/$name"
    fi
    if [ $corner = SS ]; then wc_libs+=" $lib_dir/$name"; else bc_libs+=" $lib_dir/$name"; fi
  done
done
macro_libs=""
for macro in fakeram_32x46 fakeram_512x8 fakeregfile_32x46; do
  macro_libs+=" $nldm/$macro.lib"
done
export TOP=$top OUT=$(cd "$out" && pwd) DEFINES=$defines SYN_DIR=$syn_dir RTL_F=rtl/ud.f
export WC_LIBS=$wc_libs BC_LIBS=$bc_libs MACRO_LIBS=$macro_libs

# Synthesize
echo "synth: $top ${defines:-full size}, yosys log in $OUT/yosys.log"
start=$SECONDS
cd "$repo"
yosys -q -l "$OUT/yosys.log" -c "$syn_dir/synth.tcl" >/dev/null
echo "synth: $top synthesized in $((SECONDS - start)) s"

# Time
sta -no_init -exit "$syn_dir/sta.tcl" 2>&1 | grep -v "^Warning 1111" >"$OUT/sta.log"
echo "synth: $top timed, report in $OUT/sta.log"

# Repair fanout in OpenROAD and time again on request (REPAIR=1, REPAIR_TIMING=1)
if [ "${REPAIR:-0}" = 1 ]; then
  openroad -no_init -exit "$syn_dir/repair.tcl" 2>&1 | grep -v "STA-1111" >"$OUT/repair.log"
  repaired=$(awk '/worst setup slack/ { f = 1 } f && /^clk / { print $2; exit }' "$OUT/repair.log")
  echo "synth: $top setup slack after repair ${repaired:-?} ps (WC), report in $OUT/repair.log"
fi

# Summarize
cells=$(awk '/cells$/ && !c { print $1; c = 1 }' "$OUT/stat.txt")
area=$(sed -n 's/.*Chip area for .*: *//p' "$OUT/stat.txt" | tail -1)
setup=$(awk '/worst setup slack/ { f = 1 } f && /^clk / { print $2; exit }' "$OUT/sta.log")
hold=$(awk '/worst hold slack/ { f = 1 } f && /^clk / { print $2; exit }' "$OUT/sta.log")
echo "synth: $top cells ${cells:-?} area ${area:-?} setup slack ${setup:-?} ps (WC) hold slack ${hold:-?} ps (BC)"

# Fail on a missing or negative slack
if [ -z "$setup" ] || [ -z "$hold" ] || awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }'; then
  echo "synth: $top FAILED timing, worst paths in $OUT/sta.log"
  exit 1
fi
