# ============================================================================
# cm_tof_macros.tcl : bin RAM placement of the time-of-flight unit
# ============================================================================
# The eight bin RAMs stand in two rows of four. In each row the pin edges of
# the first two face each other across a channel, and likewise the last two,
# so every pin edge looks into cells. Each pin edge lies midway between two
# M5 power straps (pitch 5.4 um from the core origin), where the strap vias
# down to M2 leave the M4 pin tracks free.

set core_x 1.026
set strap_pitch 5.4
set macro_width 8.36
set row_y {1.224 57.576}

# Pin edge of each column, in strap pitches from the core origin, and the
# orientation that turns the pins to that edge
set columns {{2 MY} {6 R0} {10 MY} {14 R0}}

set slot 0
foreach y $row_y {
  foreach column $columns {
    lassign $column pitches orientation
    set pin_x [expr {$core_x + 3.0 + $pitches * $strap_pitch}]
    if {$orientation eq "MY"} {
      set x [expr {$pin_x - $macro_width}]
    } else {
      set x $pin_x
    }
    set name "g_slot\\\[$slot\\\].u_slot.u_bins.u_ram.gen_macros.gen_bank\\\[0\\\].gen_column\\\[0\\\].gen_fakeregfile_128x64.u_macro"
    place_macro -macro_name $name -location [list [format %.3f $x] $y] -orientation $orientation
    incr slot
  }
}
