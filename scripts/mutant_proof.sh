#!/usr/bin/env bash
# Prove one egress mutant equivalent to the design with a SymbiYosys miter
# Usage: mutant_proof.sh ID OUT_FOLDER [extra read_slang options]
# MUTANT_SIZE=full proves the shipped size, otherwise the reduced size is used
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
  full) size_define="" ;;
  *)
    echo "mutant $id: FAILED, unknown MUTANT_SIZE ${MUTANT_SIZE}"
    exit 1
    ;;
esac
echo "mutant $id: size ${MUTANT_SIZE:-reduced}"

# Write the mutated copy under its own module name
python3 - "$repo" "$id" "$work/ud_egress_mut.sv" <<'PY'
import csv, sys
repo, ident, dest = sys.argv[1:]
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
print(f"mutant {ident}: line {number + 1}: '{row['old']}' -> '{row['new']}'")
lines[number] = indent + row["new"]
open(dest, "w").write("\n".join(lines).replace("module ud_egress\n", "module ud_egress_mut\n", 1))
PY

# Prove every output and register equal by k-induction from a common reset
cat >"$work/miter.sby" <<SBY
[options]
mode prove
depth 1
multiclock off
[engines]
smtbmc boolector
[script]
read_slang -D SYNTHESIS $size_define $* --top ud_egress_miter \\
  $repo/rtl/ud_pkg.sv $repo/rtl/common/ud_lowest_one.sv $repo/rtl/egress/ud_egress_cancel.sv \\
  $repo/rtl/egress/ud_egress.sv $work/ud_egress_mut.sv $repo/formal/mutants/ud_egress_miter.sv
prep -top ud_egress_miter
async2sync
SBY
cd "$work"
sby -f miter.sby >"$work/sby.log" 2>&1 || true
status=$(grep -o 'DONE ([A-Z]*' "$work/miter/logfile.txt" 2>/dev/null | tail -1 | sed 's/DONE (//')
echo "mutant $id: ${status:-no result}, log $work/miter/logfile.txt"
[ "$status" = PASS ]
