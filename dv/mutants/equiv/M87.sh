#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# Before the first grant pair_ctx_q reaches only the answers of a dropped pair and its expiry
# context, and neither is read: the ingress drops the frame without its context, and an expiry
# after a drop is masked.
exec python3 tools/mutant_equiv.py M87 --top stn_hdr_pair_ctx_view --extra rtl/units/stn_hdr_pair_stream.v \
  --extra rtl/units/stn_hdr_pair.v --extra dv/mutants/equiv/stn_hdr_pair_ctx_view.v
