# ============================================================================
# cm_top.sdc : clock and port constraints of cm_top
# ============================================================================

# Clock, in picoseconds
set clock_period 1875
set port_delay   375

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni sync_i}]]
set_input_delay  $port_delay -clock clk_i $data_inputs
set_output_delay $port_delay -clock clk_i [all_outputs]

# The reset net is unbuffered before placement, so only data pins are timed.
# rst_ni is asserted asynchronously and released through the reset
# synchronizer, and sync_i is asynchronous and enters through a two-flop
# synchronizer, so neither has a timed path from its port.
set_false_path -from [get_ports {rst_ni sync_i}]
