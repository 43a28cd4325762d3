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
      if [ -f "$nldm/$name.gz" ]; then zcat "$nldm/$name.gz" >"$lib_dir/$name.$$"; else cp "$nldm/$name" "$lib_dir/$name.$$"; fi
      mv "$lib_dir/$name.$$" "$lib_dir/$name"
    fi
    if [ $corner = SS ]; then wc_libs+=" $lib_dir/$name"; else bc_libs+=" $lib_dir/$name"; fi
  done
done
macro_libs=""
for macro in fakeram_32x46 fakeram_512x8 fakeregfile_32x46; do
  macro_libs+=" $nldm/$macro.lib"
done
export TOP=$top OUT=$(cd "$out" && pwd) DEFINES=$defines SYN_DIR=$syn_dir RTL_F=rtl/ud.f
rm -f "$OUT"/{netlist.v,netlist_repaired.v,stat.txt,sta*.log,repair.log,summary.txt,*.time}
export WC_LIBS=$wc_libs BC_LIBS=$bc_libs MACRO_LIBS=$macro_libs

# Find the repaired netlists of the child modules, given as CHILDREN="module=folder ..."
child_modules="" child_netlists=""
for child in ${CHILDREN:-}; do
  netlist=$(cd "${child#*=}" 2>/dev/null && pwd || true)/netlist_repaired.v
  test -s "$netlist" || { echo "synth: $top needs ${child%%=*} synthesized first, ${child#*=}/netlist_repaired.v is missing"; exit 1; }
  child_modules+=" ${child%%=*}" child_netlists+=" $netlist"
done
export CHILDREN=${child_modules# }

# Run one tool under /usr/bin/time, keeping its peak memory, and stop it above
# MEMORY_LIMIT GiB to protect the other jobs on the machine
timed() {
  local stage=$1 pid rss limit=$((${MEMORY_LIMIT:-14} * 1048576))
  shift
  /usr/bin/time -v -o "$OUT/$stage.time" "$@" &
  pid=$!
  while kill -0 $pid 2>/dev/null; do
    rss=$(ps -o rss= --ppid $pid | awk '{ total += $1 } END { print total + 0 }' || true)
    if [ "$rss" -gt "$limit" ]; then
      echo "synth: $top $stage stopped at $((rss / 1048576)) GiB, above MEMORY_LIMIT=${MEMORY_LIMIT:-14} GiB" >&2
      pkill -P $pid || true
    fi
    sleep 5
  done
  wait $pid
}
peak() {
  awk '/Maximum resident set size/ { printf "%.2f", $NF / 1048576 }' "$OUT/$1.time"
}

# Synthesize
echo "synth: $top ${defines:-full size}${CHILDREN:+, linking $CHILDREN}, yosys log in $OUT/yosys.log"
begin=$SECONDS start=$SECONDS
cd "$repo"
timed yosys yosys -q -l "$OUT/yosys.log" -c "$syn_dir/synth.tcl" >/dev/null ||
  { echo "synth: $top yosys failed, see $OUT/yosys.log"; exit 1; }
test -s "$OUT/netlist.v" || { echo "synth: $top yosys wrote no netlist"; exit 1; }
echo "synth: $top synthesized in $((SECONDS - start)) s, peak $(peak yosys) GiB"

# Repair slew and capacitance in OpenROAD on the netlist flattened with its
# children. REPAIR=link skips it and links the repaired children in OpenSTA.
if [ "${REPAIR:-1}" = 1 ]; then
  start=$SECONDS
  LINK_NETLISTS=$child_netlists timed repair openroad -no_init -exit "$syn_dir/repair.tcl" \
    >"$OUT/repair.log" 2>&1 || { echo "synth: $top repair failed, see $OUT/repair.log"; exit 1; }
  grep -q "^repair: wrote" "$OUT/repair.log" && test -s "$OUT/netlist_repaired.v" ||
    { echo "synth: $top repair wrote no netlist, see $OUT/repair.log"; exit 1; }
  netlists=$OUT/netlist_repaired.v
  echo "synth: $top repaired in $((SECONDS - start)) s, peak $(peak repair) GiB, $(grep -E "RSZ-00(39|38|40)" \
    "$OUT/repair.log" | sed 's/.*\] //' | tr '\n' ' ')"
elif [ "${REPAIR:-1}" = link ]; then
  netlists="$OUT/netlist.v$child_netlists"
else
  echo "synth: $top REPAIR=${REPAIR} is not 1 or link"
  exit 1
fi

# Time the netlist at both corners in one run, or one corner a run with STA_SPLIT=1
start=$SECONDS
runs="wc bc"
[ "${STA_SPLIT:-0}" = 1 ] || runs="wc_bc"
for run in $runs; do
  CORNERS=${run/_/ } NETLISTS=$netlists timed sta_$run sta -no_init -exit "$syn_dir/sta.tcl" 2>&1 |
    grep --line-buffered -v "^Warning 1111" | tee "$OUT/sta_$run.log" |
    { grep --line-buffered "^synth:\|^sta: \(cells\|[0-9]* data\|the worst\|[0-9]* units\|failing\|registered\|output\)" || true; } | sed -u "s/^sta:/synth: $top/"
  echo "synth: $top timed ${run/_/ and } in $((SECONDS - start)) s, peak $(peak sta_$run) GiB"
done
for run in $runs; do cat "$OUT/sta_$run.log"; done >"$OUT/sta.log"
echo "synth: $top timing report in $OUT/sta.log"
if grep -q "Creating black box" "$OUT/sta.log"; then
  echo "synth: $top FAILED, OpenSTA made black boxes of unknown modules, see $OUT/sta.log"
  exit 1
fi

# Fail a linked top whose registered inputs break the rule in ud.sdc or were not
# checked, or whose outputs are not all driven from its units
if [ "${REPAIR:-1}" = link ] && ! grep -q "^sta: registered inputs passed" "$OUT/sta.log"; then
  echo "synth: $top FAILED, registered inputs not driven straight from flops or not checked, see $OUT/sta.log"
  exit 1
fi
if [ "${REPAIR:-1}" = link ] && ! grep -q "^sta: outputs driven from units passed" "$OUT/sta.log"; then
  echo "synth: $top FAILED, outputs driven by the top's own cells or not checked, see $OUT/sta.log"
  exit 1
fi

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
cells=$(sed -n 's/^sta: cells \([0-9]*\)$/\1/p' "$OUT/sta.log" | head -1)
slack() {
  awk -v label="$1" 'index($0, label) == 1 { f = 1; next } f { print (($1 == "clk") ? $2 : ""); exit }' "$OUT/sta.log"
}
setup=$(slack "sta: worst setup slack (wc)")
hold=$(slack "sta: worst hold slack (bc)")
output_hold=$(slack "sta: worst hold slack at outputs (bc)")
memory=$(for stage in yosys repair sta_wc sta_bc sta_wc_bc; do
  if [ -f "$OUT/$stage.time" ]; then peak $stage && echo; fi
done | sort -n | tail -1)
summary="cells ${cells:-?} setup ${setup:-?} ps (WC) hold ${hold:-?} ps (BC)\
 output hold ${output_hold:-?} ps (BC, not failing) peak ${memory:-?} GiB time $(((SECONDS - begin) / 60)) min"
echo "$top ${defines:-full} $summary" >"$OUT/summary.txt"
echo "synth: $top $summary"

# Fail on a missing count or slack, or a negative slack. A negative output hold
# slack is only reported, because the layout flow repairs output hold after
# clock tree synthesis and make pnr fails on it.
number='^-?[0-9]+(\.[0-9]+)?$'
if ! [[ $cells =~ ^[0-9]+$ && $setup =~ $number && $hold =~ $number && $output_hold =~ $number ]]; then
  echo "synth: $top FAILED, cell count or slack not found in $OUT/sta.log"
  exit 1
fi
if awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }'; then
  echo "synth: $top FAILED timing, worst paths in $OUT/sta.log"
  exit 1
fi
