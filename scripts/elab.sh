#!/usr/bin/env bash
# Elaborate the design in Yosys and check its structure
set -euo pipefail

out=${1:-build/elab}
top=${2:-ud_top}
rtl_list=${3:-rtl/ud.f}
mkdir -p "$out"
log=$out/yosys.log
export TMPDIR=/tmp

# Read with process lowering left to proc, so that proc_dlatch sees latches
echo "elab: reading $rtl_list with read_slang (-D SYNTHESIS), top $top"
start=$SECONDS
status=0
"${YOSYS:-yosys}" -q -l "$log" -p "
  read_slang --no-proc -D SYNTHESIS -f $rtl_list --top $top
  hierarchy -check -top $top
  proc
  tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  flatten
  select t:\$buf
  write_rtlil -selected $out/buffers.il
  select -clear
  tee -o $out/check.txt check
  tee -o $out/stat.txt stat
" >/dev/null 2>&1 || status=$?
echo "elab: yosys finished in $((SECONDS - start)) s"
if [ "$status" -ne 0 ]; then
  echo "elab: FAILED, yosys stopped:"
  grep -E '^ERROR|error:' "$log" | head -20 | sed 's/^/    /'
  exit 1
fi
failed=0

# Check for latches made by proc
latches=$(grep -c -v -E '^\s*$' "$out/latches.txt" || true)
if [ "$latches" -eq 0 ]; then
  echo "elab: no latch cell after proc"
else
  echo "elab: FAILED, $latches latches after proc:"
  head -20 "$out/latches.txt" | sed 's/^/    /'
  failed=1
fi

# Check loops, undriven and multiply driven nets
problems=$(sed -n 's/^Found and reported \([0-9]*\) problems\./\1/p' "$out/check.txt")
if [ "$problems" = 0 ]; then
  echo "elab: check found no combinational loop, no undriven and no multiply driven net"
else
  echo "elab: FAILED, check reported ${problems:-unknown} problems:"
  grep -E '^Warning' "$out/check.txt" | head -20 | sed 's/^/    /'
  echo "    (read_slang turns an always_comb that misses a path into a loop through its own variable)"
  failed=1
fi

# Check for variables never assigned. read_slang drives them from an x
# constant through a buffer, which check cannot see. A register bit that
# only the reset branch assigns is read the same way, so it is reported too.
undriven=$(awk '/^  cell \$buf/ { in_buf = 1 } in_buf && /connect \\A/ && /[0-9]+'"'"'x/ { x = 1 }
  in_buf && /connect \\Y/ { if (x) { sub(/^ *connect \\Y /, ""); print } x = 0 }
  /^  end/ { in_buf = 0 }' "$out/buffers.il")
if [ -z "$undriven" ]; then
  echo "elab: no variable driven only by its x initial value"
else
  echo "elab: FAILED, variables never assigned, or assigned only in the reset branch:"
  echo "$undriven" | head -20 | sed 's/^/    /'
  failed=1
fi

grep -E '^ +[0-9]+ +(cells|memories|memory bits)$|Number of cells' "$out/stat.txt" | head -5 |
  sed 's/^ */elab: /'
if [ "$failed" -ne 0 ]; then
  echo "elab: FAILED, log $log"
  exit 1
fi
echo "elab: $top passed every check"
