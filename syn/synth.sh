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
rm -f "$OUT/netlist_repaired.v"
export WC_LIBS=$wc_libs BC_LIBS=$bc_libs MACRO_LIBS=$macro_libs

# Synthesize
echo "synth: $top ${defines:-full size}, yosys log in $OUT/yosys.log"
start=$SECONDS
cd "$repo"
yosys -q -l "$OUT/yosys.log" -c "$syn_dir/synth.tcl" >/dev/null
echo "synth: $top synthesized in $((SECONDS - start)) s"

# Repair slew and capacitance in OpenROAD, unless REPAIR=0, then time the netlist
netlist=$OUT/netlist.v
if [ "${REPAIR:-1}" = 1 ]; then
  start=$SECONDS
  openroad -no_init -exit "$syn_dir/repair.tcl" 2>&1 | grep -v "STA-1111" >"$OUT/repair.log"
  test -s "$OUT/netlist_repaired.v" || { echo "synth: $top repair wrote no netlist, see $OUT/repair.log"; exit 1; }
  netlist=$OUT/netlist_repaired.v
  echo "synth: $top repaired in $((SECONDS - start)) s, $(grep -E "RSZ-00(39|38|40)" "$OUT/repair.log" |
    sed 's/.*\] //' | tr '\n' ' ')"
fi
start=$SECONDS
NETLIST=$netlist sta -no_init -exit "$syn_dir/sta.tcl" 2>&1 | grep --line-buffered -v "^Warning 1111" |
  tee "$OUT/sta.log" | { grep --line-buffered "^sta: group" || true; } | sed -u "s/^sta:/synth: $top/"
echo "synth: $top timed in $((SECONDS - start)) s, report in $OUT/sta.log"

# Sum the generic gates of every submodule, by module and instance name
awk '
  /^=== design hierarchy ===/ { exit }
  /^=== / { name = $2; next }
  / cells$/ && name != "" {
    module = name; sub(/\$.*/, "", module)
    instance = name; sub(/.*\./, "", instance); gsub(/\[[0-9]+\]/, "", instance)
    if (instance == name) instance = "(top)"
    key = module " " instance; count[key]++; local[key] += $1; name = ""
  }
  END { for (key in count) print key, count[key], local[key] }' "$OUT/submodules.txt" |
  sort -k4,4nr | awk '
    BEGIN { printf "%-24s %-20s %9s %10s\n", "module", "instance", "instances", "gates" }
    { printf "%-24s %-20s %9d %10d\n", $1, $2, $3, $4; total += $4 }
    END { printf "%-24s %-20s %9s %10d\n", "total", "", "", total }' >"$OUT/submodules_summary.txt"
awk '
  /^=== design hierarchy ===/ { exit }
  /^=== / { name = $2; next }
  / cells$/ && name != "" {
    path = name; sub(/^[^$]*\$?/, "", path); split(path, part, ".")
    child = (part[2] == "") ? "(top)" : part[2]; gsub(/\[[0-9]+\]/, "", child)
    local[child] += $1; name = ""
  }
  END { for (child in local) print child, local[child] }' "$OUT/submodules.txt" |
  sort -k2,2nr | awk '
    BEGIN { printf "\n%-24s %10s\n", "child instance", "gates" }
    { printf "%-24s %10d\n", $1, $2 }' >>"$OUT/submodules_summary.txt"
echo "synth: $top generic gates per submodule in $OUT/submodules_summary.txt"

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
