#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The synthesis-based check ran out of time on stn_me, so this proof runs k-induction on the
# search control and SAD pipeline of both copies side by side. The rest of stn_me is the same
# in both and sees them only at their ports, with the RAM read data and the decision's busy
# flag shared because they follow from ports that the proof shows equal.
work=build/mutants/equiv/M17
rm -rf "$work"
mkdir -p "$work/mutant/rtl/units"
cp rtl/units/stn_me_sad.v "$work/mutant/rtl/units/stn_me_sad.v"
python3 - "$work/mutant" <<'PY'
import sys
sys.path.insert(0, "dv/mutants")
import run_mutants
rows = {row["id"]: row for row in run_mutants.read_rows("dv/mutants/mutants.tsv")}
sys.exit(0 if run_mutants.apply(rows["M17"], sys.argv[1]) else 1)
PY
sed 's/^module stn_me_sad /module stn_me_sad_mutant /' "$work/mutant/rtl/units/stn_me_sad.v" > "$work/stn_me_sad_mutant.v"

cat > "$work/twin.sby" <<SBY
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top stn_me_search_twin stn_me_ctrl.v stn_me_sad.v stn_me_sad_mutant.v stn_me_search_twin.sv
prep -top stn_me_search_twin

[files]
$PWD/rtl/include/stn_consts.vh
$PWD/rtl/include/stn_defs.vh
$PWD/rtl/units/stn_me_ctrl.v
$PWD/rtl/units/stn_me_sad.v
$PWD/$work/stn_me_sad_mutant.v
$PWD/dv/mutants/equiv/stn_me_search_twin.sv
SBY
sby -f -d "$work/twin" "$work/twin.sby" | tail -3
grep -q PASS "$work/twin/status"
