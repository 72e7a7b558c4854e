#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw the mutant lines of each unit
# ============================================================================
# Prints FILE:LINE KIND for every drawn line. The same seed gives the same lines
# for the same tree.
set -euo pipefail
cd "$(dirname "$0")/../.."
seed=${1:-20261219}

draw() {
  local kind=$1 count=$2
  shift 2
  python3 dv/mutants/candidates.py "$kind" "$@" | shuf -n "$count" --random-source=<(yes "$seed") |
    sed "s/\$/ $kind/"
}

# Quotas per unit, half of them control lines
draw control 4 rtl/cm_tree.sv rtl/cm_tree_level.sv
draw data    3 rtl/cm_tree.sv rtl/cm_tree_level.sv
draw control 2 rtl/cm_rel.sv
draw data    1 rtl/cm_rel.sv
draw control 1 rtl/cm_time.sv
draw data    2 rtl/cm_time.sv
draw control 2 rtl/cm_cfd_lane.sv
draw data    1 rtl/cm_cfd_lane.sv
draw control 1 rtl/cm_adc.sv
draw data    2 rtl/cm_adc.sv
draw control 3 rtl/cm_regs.sv rtl/cm_regs_apb.sv rtl/cm_regs_calc.sv rtl/cm_regs_channel.sv \
  rtl/cm_regs_counter.sv rtl/cm_regs_ring.sv
draw data    4 rtl/cm_regs.sv rtl/cm_regs_apb.sv rtl/cm_regs_calc.sv rtl/cm_regs_channel.sv \
  rtl/cm_regs_counter.sv rtl/cm_regs_ring.sv
draw control 2 rtl/lib/cm_fifo.sv rtl/lib/cm_sync.sv rtl/lib/cm_rst_sync.sv
draw data    2 rtl/lib/cm_fifo.sv rtl/lib/cm_sync.sv rtl/lib/cm_rst_sync.sv

# A drawn line on which no one-line fault elaborates is replaced by one line of
# the same files and kind, drawn with the next seed (rtl/cm_tree.sv:150 and
# rtl/cm_regs.sv:108)
seed=$((seed + 1))
draw control 1 rtl/cm_tree.sv rtl/cm_tree_level.sv
draw data    1 rtl/cm_regs.sv rtl/cm_regs_apb.sv rtl/cm_regs_calc.sv rtl/cm_regs_channel.sv \
  rtl/cm_regs_counter.sv rtl/cm_regs_ring.sv
