#!/usr/bin/env bash
# Prove one mutant of the output unit or the tenant queue equivalent to the design with a SymbiYosys miter
# Usage: mutant_proof.sh ID OUT_FOLDER [extra read_slang options]
# MUTANT_SIZE=full proves the shipped size and MUTANT_SIZE=layout the layout size, otherwise the reduced size is used
set -euo pipefail
id=$1
out=$2
shift 2
repo=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
work=$(cd "$out" && pwd)/m$id
mkdir -p "$work"
export TMPDIR=/tmp TERM=${TERM:-xterm}

# Pick the size
case ${MUTANT_SIZE:-reduced} in
  reduced) size_define="-D UD_REDUCED" ;;
  layout) size_define="-D UD_LAYOUT" ;;
  full) size_define="" ;;
  *)
    echo "mutant $id: FAILED, unknown MUTANT_SIZE ${MUTANT_SIZE}"
    exit 1
    ;;
esac
echo "mutant $id: size ${MUTANT_SIZE:-reduced}"

# Write the mutated copy under its own module name
module=$(python3 - "$repo" "$id" "$work" <<'PY'
import csv, os, sys
repo, ident, work = sys.argv[1:]
rows = {r["id"]: r for r in csv.DictReader(open(f"{repo}/dv/mutants/mutants.tsv"), delimiter="\t",
                                           quoting=csv.QUOTE_NONE, escapechar="\\")}
row = rows[ident]
lines = open(f"{repo}/{row['file']}").read().split("\n")
hits = [i for i, l in enumerate(lines) if l.split("//")[0].strip() == row["old"]]
number = int(row["line"]) - 1
if number >= len(lines) or lines[number].split("//")[0].strip() != row["old"]:
    if len(hits) != 1:
        sys.exit(f"mutant {ident}: line not found")
    number = hits[0]
indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
module = os.path.splitext(os.path.basename(row["file"]))[0]
print(f"mutant {ident}: line {number + 1}: '{row['old']}' -> '{row['new']}'", file=sys.stderr)
lines[number] = indent + row["new"]
text = "\n".join(lines).replace(f"module {module}\n", f"module {module}_mut\n", 1)
open(f"{work}/{module}_mut.sv", "w").write(text)
print(module)
PY
)

# Pick the sources and solver of the mutated module
case $module in
  ud_egress)
    sources="$repo/rtl/common/ud_lowest_one.sv $repo/rtl/egress/ud_egress_cancel.sv $repo/rtl/egress/ud_egress_arbiter.sv \
      $repo/rtl/egress/ud_egress.sv"
    engine=boolector
    ;;
  ud_sched_queue)
    sources="$repo/rtl/common/ud_ram_1r1w.sv $repo/rtl/sched/ud_sched_queue.sv"
    engine=bitwuzla
    ;;
  *)
    echo "mutant $id: FAILED, no miter for $module"
    exit 1
    ;;
esac

# Prove every output and register equal by k-induction from a common reset
cat >"$work/miter.sby" <<SBY
[options]
mode prove
depth 1
multiclock off
[engines]
smtbmc $engine
[script]
read_slang -D SYNTHESIS $size_define $* --top ${module}_miter \\
  $repo/rtl/ud_pkg.sv $sources $work/${module}_mut.sv $repo/formal/mutants/${module}_miter.sv
prep -top ${module}_miter
async2sync
SBY
cd "$work"
sby -f miter.sby >"$work/sby.log" 2>&1 || true
status=$(grep -o 'DONE ([A-Z]*' "$work/miter/logfile.txt" 2>/dev/null | tail -1 | sed 's/DONE (//')
echo "mutant $id: ${status:-no result}, log $work/miter/logfile.txt"
[ "$status" = PASS ]
