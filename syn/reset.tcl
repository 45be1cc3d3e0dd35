set clock_period [get_property [get_clocks clk] period]
set reference [lindex [all_registers -clock_pins -edge_triggered] 0]
set_input_delay -clock clk -reference_pin $reference -max [expr {0.50 * $clock_period}] [get_ports rst]
set_input_delay -clock clk -reference_pin $reference -min [expr {0.05 * $clock_period}] [get_ports rst]
