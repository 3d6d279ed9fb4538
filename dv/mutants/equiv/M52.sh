#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# frame_ctx is read only at a row start, which needs frame_ok, and the clock that sets frame_ok loads it.
exec python3 tools/mutant_equiv.py M52 --top stn_ring_sched --extra rtl/common/stn_ring_sched.v
