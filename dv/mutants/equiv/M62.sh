#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# Equal sums give a zero difference down either branch.
exec python3 tools/mutant_equiv.py M62 --top stn_hdr_motion --extra rtl/units/stn_hdr_motion_box.v \
  --extra rtl/units/stn_hdr_motion.v
