#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# out_block_end is read only when a beat issues, so it is loaded before it is used.
exec python3 tools/mutant_equiv.py M13 --top stn_band_out
