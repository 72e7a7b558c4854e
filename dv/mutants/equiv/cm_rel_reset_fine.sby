[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_rel.sv cm_rel_reset_fine.sv --top cm_rel_reset_fine
prep -top cm_rel_reset_fine
async2sync
flatten

[files]
../../../rtl/cm_pkg.sv
../../../rtl/lib/cm_fifo.sv
../../../rtl/sim/cm_ram_1r1w.sv
../../../rtl/cm_rel.sv
cm_rel_reset_fine.sv
