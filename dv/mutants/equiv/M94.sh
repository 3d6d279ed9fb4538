#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The wider constant is cut back to COL_W bits, which leaves the same value. The synthesis-based
# check gave no answer on stn_ltm_collapse, so the open equivalence passes prove this row.
exec bash dv/mutants/equiv/stn_ltm_collapse_equiv.sh M94
