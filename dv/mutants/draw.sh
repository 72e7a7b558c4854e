#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw the mutant lines of each unit
# ============================================================================
# Prints FILE:LINE KIND for every drawn line. The same seed gives the same lines
# for the same tree. The second argument picks the set: release (the thirty
# lines of every unit), bank (the bank logic of the second model bank),
# multiclass (the logic of multi-class models), msr (the multiplicity
# analyzer), tof (the time-of-flight unit and the fine store), gain (the
# gain tracking unit and its registers) or macro (the two ASAP7 RAM
# wrappers).
set -euo pipefail
cd "$(dirname "$0")/../.."
seed=${1:-77031}
set_name=${2:-release}

draw() {
  local kind=$1 count=$2
  shift 2
  python3 dv/mutants/candidates.py "$kind" "$@" | shuf -n "$count" --random-source=<(yes "$seed") |
    sed "s/\$/ $kind/"
}

# One control and one data line per unit
both() {
  draw control 1 "$@"
  draw data    1 "$@"
}

# Bank logic: the bank register block whole, and the lines of the other units
# that name a bank
if [ "$set_name" = bank ]; then
  both rtl/cm_regs_bank.sv
  both --match bank rtl/cm_arb.sv rtl/cm_fab.sv
  both --match bank rtl/cm_tree.sv rtl/cm_tree_level.sv
  exit 0
fi

# Multi-class logic: the lines of the tree engine that name a class or a
# score, the class registers of a bank, and the record field of the winner
if [ "$set_name" = multiclass ]; then
  both --match class rtl/cm_tree.sv
  both --match score rtl/cm_tree.sv
  both --match class rtl/cm_regs_bank.sv
  draw data 1 --match model_class rtl/cm_dma_format.sv rtl/cm_fab_stage.sv
  exit 0
fi

# Multiplicity analyzer: the unit's control and history, its results, and its
# register block
if [ "$set_name" = msr ]; then
  both rtl/cm_msr.sv rtl/cm_msr_history.sv
  both rtl/cm_bin_array.sv rtl/cm_msr_totals.sv
  draw control 1 rtl/cm_regs_msr.sv
  # The first data line drawn is the empty default arm of a case, which takes
  # no usual fault, and every other seed draws it too, so the second line of
  # a draw of two stands in for it
  draw data 2 rtl/cm_regs_msr.sv | tail -n 1
  exit 0
fi

# Time of flight: the unit and its slots, the fine store of the release
# stage (the lines of cm_rel that name a fine field, a refill or the store's
# RAM), and the unit's register block
if [ "$set_name" = tof ]; then
  both rtl/cm_tof.sv rtl/cm_tof_slot.sv
  both --match fine rtl/cm_rel.sv
  draw control 1 --match refill rtl/cm_rel.sv
  both rtl/cm_regs_tof.sv
  exit 0
fi

# Gain tracking: the unit and its register block
if [ "$set_name" = gain ]; then
  both rtl/cm_gain.sv
  both rtl/cm_regs_gain.sv
  exit 0
fi

# ASAP7 RAM wrappers: one control and one data line of each
if [ "$set_name" = macro ]; then
  # The first control line drawn from each is elaboration-time code, on
  # which no fault both elaborates and changes the design, and the next seeds
  # draw the same line. The last line of a draw of two stands in
  draw control 2 rtl/asap7/cm_ram_1rw.sv | tail -n 1
  draw data    1 rtl/asap7/cm_ram_1rw.sv
  draw control 2 rtl/asap7/cm_ram_1r1w.sv | tail -n 1
  draw data    1 rtl/asap7/cm_ram_1r1w.sv
  exit 0
fi

both rtl/cm_front.sv
both rtl/cm_wbuf.sv
both rtl/cm_feat.sv
both rtl/cm_cfd_lane.sv
both rtl/cm_adc.sv
both rtl/cm_time.sv
both rtl/cm_tree.sv rtl/cm_tree_level.sv
both rtl/cm_arb.sv
both rtl/cm_hist.sv
both rtl/cm_fab_wave.sv
both rtl/cm_fab_stage.sv
both rtl/cm_dma.sv rtl/cm_dma_axi.sv rtl/cm_dma_format.sv rtl/cm_dma_ring.sv
both rtl/cm_regs.sv rtl/cm_regs_apb.sv rtl/cm_regs_calc.sv rtl/cm_regs_channel.sv \
  rtl/cm_regs_counter.sv rtl/cm_regs_ring.sv
both rtl/lib/cm_fifo.sv rtl/lib/cm_sync.sv rtl/lib/cm_rst_sync.sv

# The two smallest units get one line each
draw control 1 rtl/cm_fab.sv
draw data    1 rtl/cm_rel.sv
