#!/usr/bin/env bash
# Gate-level checks of the layout-size netlist
set -uo pipefail

netlist=${1:?netlist}
out=${2:?output folder}
jobs=${3:-2}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"
failed=0

test -s "$netlist" || { echo "gates: no netlist $netlist"; exit 1; }
for file in "$cells"/asap7sc7p5t_{SIMPLE,AO,OA,INVBUF,SEQ}_RVT_*.v "$cells/empty.v"; do
  test -s "$file" || { echo "gates: missing cell model $file"; exit 1; }
done
echo "gates: netlist $netlist, $(grep -c "ASAP7_75t_R \|fake" "$netlist") cell instances"

# Run the reset from X in Icarus with the PDK cell models
echo "gates: building the reset check in Icarus"
if iverilog -g2012 -o "$out/reset.vvp" -s ud_gates_reset dv/gates/ud_gates_reset.v "$netlist" \
  dv/gates/fake*.v "$cells"/*RVT*.v "$cells/empty.v" >"$out/reset_build.log" 2>&1; then
  vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1
  grep "^gates-reset:" "$out/reset.log" | head -40
  if ! grep -q "^gates-reset: PASSED" "$out/reset.log"; then
    echo "gates: reset from X FAILED, log $out/reset.log"
    failed=1
  fi
else
  tail -20 "$out/reset_build.log"
  echo "gates: Icarus build FAILED, log $out/reset_build.log"
  failed=1
fi

# Run the smoke test in Verilator, with flop models in place of the PDK's
# sequential cells, whose UDP tables Verilator does not read. Every file is
# read at 1 ps, because the cell models' 1 ns timescale would otherwise carry
# over to the testbench files that follow them.
echo "gates: building the smoke test on the netlist in Verilator"
model=$out/smoke/Vud_tb_top
if verilator --binary --timing --assert -j "$jobs" --output-groups 0 --output-split-cfuncs 1000 \
  --timescale-override 1ps/1ps --x-initial unique --x-assign unique --top-module ud_tb_top \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  +define+UD_LAYOUT +define+UD_GATES rtl/ud_pkg.sv "$netlist" dv/gates/fake*.v dv/gates/asap7_flops.v \
  "$cells"/asap7sc7p5t_{SIMPLE,AO,OA,INVBUF}_RVT_*.v \
  -f dv/ref/ref.f -f dv/tb/tb.f --Mdir "$out/smoke" -o Vud_tb_top >"$out/smoke_build.log" 2>&1; then
  echo "gates: running smoke seed 1"
  "$model" +TEST=smoke +SEED=1 +verilator+rand+reset+2 +verilator+seed+1 >"$out/smoke.log" 2>&1
  if grep -q "^TEST smoke PASSED" "$out/smoke.log" && ! grep -q "%Error" "$out/smoke.log"; then
    echo "gates: smoke on the netlist passed"
  else
    grep -m 10 -E "ERROR|%Error|watchdog|FAILED" "$out/smoke.log" | sed 's/^/    /'
    echo "gates: smoke on the netlist FAILED, log $out/smoke.log"
    failed=1
  fi
else
  grep -m 20 "%Error" "$out/smoke_build.log" | sed 's/^/    /'
  echo "gates: Verilator build FAILED, log $out/smoke_build.log"
  failed=1
fi

if [ "$failed" -ne 0 ]; then
  echo "gates: FAILED"
  exit 1
fi
echo "gates: passed"
