#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# plan_flag is loaded on every clock after reset, and a row can start no sooner than two clocks later.
exec python3 tools/mutant_equiv.py M50 --top stn_ring_sched --extra rtl/common/stn_ring_sched.v
