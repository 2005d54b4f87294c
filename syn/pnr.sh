#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
work=${HB_PNR_WORK:-$root/build/pnr}

# Yosys's abc can hang on a long TMPDIR
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-4}

# FLOW
# A failed stage stops here, and the report below is never reached.
mkdir -p "$work"
make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  WORK_HOME="$work" \
  HB_SIZE=reduced \
  finish

# REPORT
"$root/syn/pnr_report.sh" "$work"
