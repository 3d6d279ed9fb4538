#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The wider reset constant is all zeros, as is the original. The synthesis-based check gave no
# answer on stn_hdr_motion, so the open equivalence passes prove this row.
exec bash dv/mutants/equiv/stn_hdr_motion_equiv.sh M77
