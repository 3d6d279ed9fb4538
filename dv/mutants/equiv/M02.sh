#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The ingress marks the first beat after reset with ing_sof, which sets sof_pending anyway.
exec python3 tools/mutant_equiv.py M02 --top stn_band_cur_first_sof --extra dv/mutants/equiv/stn_band_cur_first_sof.v
