#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# out_row_end is read only with out_valid, and its release step is zero until out_cur_release is loaded.
exec python3 tools/mutant_equiv.py M12 --top stn_band_out
