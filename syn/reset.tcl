set clock_period [get_property [get_clocks clk] period]
set reference [lindex [all_registers -clock_pins -edge_triggered] 0]

# The ports must be idle from the first cycle of reset (Kenmare-SCB Interface, section Reset), so rst
# reaches the valid, ready and irq outputs through gates, and an input-to-output path has no budget
# under the even split of the cycle. rst is taken to come from the reset synchronizer, a register with
# no logic before its tree, so it is given a quarter of the cycle instead of half, and the rest goes to
# its path through the unit.
set_input_delay -clock clk -reference_pin $reference -max [expr {0.25 * $clock_period}] [get_ports rst]
set_input_delay -clock clk -reference_pin $reference -min [expr {0.02 * $clock_period}] [get_ports rst]
