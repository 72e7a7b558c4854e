[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang cm_pkg.sv cm_fifo.sv cm_fab_wave.sv cm_fab_wave_reset_read.sv --top cm_fab_wave_reset_read
prep -top cm_fab_wave_reset_read
async2sync
flatten

[files]
../../../rtl/cm_pkg.sv
../../../rtl/lib/cm_fifo.sv
../../../rtl/cm_fab_wave.sv
cm_fab_wave_reset_read.sv
