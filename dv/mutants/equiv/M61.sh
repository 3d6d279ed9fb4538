#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The wider reset constant is all zeros, as is the original.
exec python3 tools/mutant_equiv.py M61 --top stn_hdr_motion --extra rtl/units/stn_hdr_motion_box.v \
  --extra rtl/units/stn_hdr_motion.v
