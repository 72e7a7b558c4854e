# ============================================================================
# cm_top.sdc : clock and port constraints of cm_top and its units
# ============================================================================

# Clock, in picoseconds
set clock_period   1875
set port_delay_max 375
set port_delay_min 0

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Ports. A unit laid out alone may lack sync_i, so the lookup is quiet.
set async_inputs [get_ports -quiet sync_i]
set reset_input  [get_ports rst_ni]
set data_inputs  [delete_from_list [all_inputs] [concat [get_ports clk_i] $reset_input $async_inputs]]

# A port is launched or captured by a flop of the next block, whose output
# may change right after the edge, so the minimum delay is 0 and hold is
# checked on every port path.
set_input_delay  -max $port_delay_max -clock clk_i $data_inputs
set_input_delay  -min $port_delay_min -clock clk_i $data_inputs
set_output_delay -max $port_delay_max -clock clk_i [all_outputs]
set_output_delay -min $port_delay_min -clock clk_i [all_outputs]

# sync_i is asynchronous and enters through a two-flop synchronizer, so it has
# no timed path from its port.
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# The reset net is unbuffered before placement, so synthesis times data pins
# only. rst_ni of cm_top is asserted asynchronously and released through the
# reset synchronizer. In a unit, rst_ni is the output of that synchronizer, so
# the layout flow (which sets DESIGN_NAME) times its release like an input.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "cm_top"} {
  set_input_delay -max $port_delay_max -clock clk_i $reset_input
  set_input_delay -min $port_delay_min -clock clk_i $reset_input
} else {
  set_false_path -from $reset_input
}
