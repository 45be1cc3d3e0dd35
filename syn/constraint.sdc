set clk_period 1876

create_clock -name clk -period $clk_period [get_ports clk]

# a fifth of the cycle on each side of a unit boundary, and an input holds for a twentieth of the
# cycle after the launching edge
set port_max [expr {0.20 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_min 0

# ports are timed from the clock pin of one of the unit's own registers, so that once the clock tree
# is built the neighbouring unit launches and captures with the same latency as this one
set reference [lindex [all_registers -clock_pins -edge_triggered] 0]

# the reset fans out unbuffered until placement, so it is left out here and constrained by reset.tcl
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst"} {
    lappend data_inputs $port
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

set_input_delay -clock clk -reference_pin $reference -max $port_max $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $port_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $output_min [all_outputs]
