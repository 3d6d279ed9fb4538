#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# hold_ctx_q is read only while hold_q is set, and the clock that sets hold_q loads it.
exec python3 tools/mutant_equiv.py M68 --top stn_hdr_pair_stream --extra rtl/units/stn_hdr_pair_stream.v
