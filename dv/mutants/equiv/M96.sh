#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# At a sum of exactly GP_MAX the clamp writes the value the sum already has. The synthesis-based
# check gave no answer on stn_ltm_collapse, so the open equivalence passes prove this row.
exec bash dv/mutants/equiv/stn_ltm_collapse_equiv.sh M96
