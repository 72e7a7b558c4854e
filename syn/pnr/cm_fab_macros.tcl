# ============================================================================
# cm_fab_macros.tcl : staging buffer placement of the record fabric
# ============================================================================
# The staging buffer stands at the bottom of the core with its pins to the
# left. Its pin edge lies midway between two M5 power straps (pitch 5.4 um
# from the core origin), where the strap vias down to M2 leave the M4 pin
# tracks free.

set core_x 1.026
set strap_pitch 5.4
set pin_x [expr {$core_x + 3.0 + 9 * $strap_pitch}]

place_macro \
  -macro_name "u_stage.u_samples.gen_macros.gen_bank\\\[0\\\].gen_column\\\[0\\\].gen_fakeregfile_128x64.u_macro" \
  -location [list [format %.3f $pin_x] 1.848] -orientation MX
