#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The synthesis-based check ran out of time on stn_regs, so this proof runs k-induction on
# both copies side by side. The mutant leaves tnr_seen set at a close, and close_fire never
# reads it before the next grant of that context clears it.
work=build/mutants/equiv/M22
rm -rf "$work"
mkdir -p "$work/mutant/rtl/units"
cp rtl/units/stn_regs.v "$work/mutant/rtl/units/stn_regs.v"
python3 - "$work/mutant" <<'PY'
import sys
sys.path.insert(0, "dv/mutants")
import run_mutants
rows = {row["id"]: row for row in run_mutants.read_rows("dv/mutants/mutants.tsv")}
sys.exit(0 if run_mutants.apply(rows["M22"], sys.argv[1]) else 1)
PY
sed 's/^module stn_regs /module stn_regs_mutant /' "$work/mutant/rtl/units/stn_regs.v" > "$work/stn_regs_mutant.v"

cat > "$work/twin.sby" <<SBY
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top stn_regs_twin stn_regs.v stn_regs_lut.v stn_apb.v stn_regs_mutant.v stn_regs_twin.sv
prep -top stn_regs_twin

[files]
$PWD/rtl/include/stn_consts.vh
$PWD/rtl/include/stn_defs.vh
$PWD/rtl/units/stn_regs.v
$PWD/rtl/common/stn_regs_lut.v
$PWD/rtl/common/stn_apb.v
$PWD/$work/stn_regs_mutant.v
$PWD/dv/mutants/equiv/stn_regs_twin.sv
SBY
sby -f -d "$work/twin" "$work/twin.sby" | tail -3
grep -q PASS "$work/twin/status"
