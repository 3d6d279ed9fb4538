#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The open equivalence passes pair the registers of both copies by name and prove every pair
# equal in any state, not only from reset.
id=${1:?row}
work=build/mutants/equiv/$id-open
rm -rf "$work"
mkdir -p "$work/mutant/rtl/units"
cp rtl/units/stn_ltm_collapse.v "$work/mutant/rtl/units/stn_ltm_collapse.v"
python3 - "$work/mutant" "$id" <<'PY'
import sys
sys.path.insert(0, "dv/mutants")
import run_mutants
rows = {row["id"]: row for row in run_mutants.read_rows("dv/mutants/mutants.tsv")}
sys.exit(0 if run_mutants.apply(rows[sys.argv[2]], sys.argv[1]) else 1)
PY

load() {
  cat <<YS
read_slang -I rtl/include --top stn_ltm_collapse rtl/common/stn_lut_interp.v $1
prep -top stn_ltm_collapse
memory
flatten
async2sync
rename stn_ltm_collapse $2
design -stash $2
YS
}

# Both copies, then the proof
{
  load rtl/units/stn_ltm_collapse.v gold
  load "$work/mutant/rtl/units/stn_ltm_collapse.v" gate
  cat <<YS
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
YS
} > "$work/equiv.ys"
yosys -q -l "$work/equiv.log" "$work/equiv.ys"
grep "proven and" "$work/equiv.log"
