#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."

# The registers read wr_err_ctx only with wr_err, which is low until the first response loads both.
exec python3 tools/mutant_equiv.py M30 --top stn_wr_err_view --extra dv/mutants/equiv/stn_wr_err_view.v
