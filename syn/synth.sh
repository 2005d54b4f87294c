#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
work=$root/build/synth
platform=$FLOW_HOME/platforms/ihp-sg13g2
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram
macro=RM_IHPSG13_2P_256x32_c2_bm_bist

# Yosys's abc can hang on a long TMPDIR
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-4}

# SYNTHESIS
mkdir -p "$work"
make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  WORK_HOME="$work" \
  synth

results=$work/results/ihp-sg13g2/hb_iocb/base
reports=$work/reports/ihp-sg13g2/hb_iocb/base

# AREA BY UNIT
# Every module is uniquified per instance, so the instance path in its name
# gives the unit. The line RAM wrappers hold only macros and count apart.
awk '
  /^=== / { module = $2 }
  / cells$/ && module != "" { cells[module] = $1 }
  /Chip area for module/ {
    area = $NF
    unit = module
    if (module ~ /^hb_ram_2p/) {
      unit = "RAM macros"
    } else if (module ~ /\$hb_iocb\.u_/) {
      sub(/^[^$]*\$hb_iocb\.u_/, "", unit)
      sub(/\..*$/, "", unit)
      unit = "hb_" unit
    }
    unit_cells[unit] += cells[module]
    unit_area[unit] += area
    total_cells += cells[module]
    total_area += area
    module = ""
  }
  END {
    printf "%-16s %8s %14s\n", "unit", "cells", "area_um2"
    for (unit in unit_area) {
      printf "%-16s %8d %14.0f\n", unit, unit_cells[unit], unit_area[unit] | "sort"
    }
    close("sort")
    printf "%-16s %8d %14.0f\n", "total", total_cells, total_area
  }
' "$reports/synth_stat.txt" | tee "$reports/unit_area.txt"

# SLOW CORNER TIMING
HB_SLOW_LIBS="$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib $sram/lib/${macro}_slow_1p08V_125C.lib" \
  HB_NETLIST=$results/1_2_yosys.v \
  HB_MACRO=$macro \
  HB_SDC=$root/syn/hb_iocb.sdc \
  HB_PATH_COUNT=${HB_PATH_COUNT:-10} \
  sta -no_splash -threads "$NUM_CORES" -exit "$root/syn/timing.tcl" | tee "$reports/timing_slow.txt"

echo "reports in $reports"
