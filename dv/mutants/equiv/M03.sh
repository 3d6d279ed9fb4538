#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# wr_flag_s1 is loaded with wr_valid_s1 and read only with it.
exec python3 tools/mutant_equiv.py M03 --top stn_band_cur
