#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The wider constant is cut back to the lane width, which leaves the same value. The wrapper sets
# four beats to a word, because the lanes are not built for one.
exec python3 tools/mutant_equiv.py M54 --top stn_ring_sched_words --extra rtl/common/stn_ring_sched.v \
  --extra dv/mutants/equiv/stn_ring_sched_words.v
