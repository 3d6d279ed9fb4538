#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# row_odd is read only inside a row, and the row start loads it.
exec python3 tools/mutant_equiv.py M15 --top stn_band_ref
