#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# Equal sums give a zero difference down either branch. The synthesis-based check ran out of its
# budget on stn_hdr_motion, so the open equivalence passes prove this row.
exec bash dv/mutants/equiv/stn_hdr_motion_equiv.sh M62
