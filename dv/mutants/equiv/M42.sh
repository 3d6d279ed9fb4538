#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# plan_last is read only at a row start, which needs plan_ok, and the clock that sets plan_ok loads it.
exec python3 tools/mutant_equiv.py M42 --top stn_ring_sched --extra rtl/common/stn_ring_sched.v
