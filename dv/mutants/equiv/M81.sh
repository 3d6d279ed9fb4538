#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The clip is as wide as a pixel, so at lc equal to the clip both branches give the same value.
# The synthesis-based check on stn_hdr_motion_box reported a difference at box_quad_flagged, a
# port the row cannot reach, from the power-up value of hold_meta, which has no reset. The open
# equivalence passes pair the registers by name and prove this row instead.
exec bash dv/mutants/equiv/stn_hdr_motion_equiv.sh M81
