# ============================================================================
# hold_repair.tcl : second hold repair after the clock tree
# ============================================================================
# The stock repair adds at most 20 percent new buffers and stops there. A
# block with thousands of port bits that enter flops through a gate or two
# needs a chain of hold buffers on each, so hold is repaired again here
# without the cap.

repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose

detailed_placement
check_placement -verbose
