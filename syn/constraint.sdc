set clk_period 1876

create_clock -name clk -period $clk_period [get_ports clk]

# Jitter and the skew between units, which no unit's own clock tree shows. Inside a unit the
# propagated clocks of the layout give the skew as well, so there the margin is pessimistic.
set_clock_uncertainty -setup 75 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Every unit is placed beside others that are run through the same constraints, so the two sides of a
# boundary share one cycle. Each side takes half, and a path through a unit from an input to an
# output has no budget left, because its neighbours have used the cycle.
set port_max [expr {0.50 * $clk_period}]

# An input holds for a fiftieth of the cycle after the launching edge. Every output guarantees that
# hold to its neighbour, so its minimum delay is the same figure taken as negative. At a twentieth,
# most outputs driven straight from a register needed hold buffers, and the hold repair of kmr_mem
# stopped at the resizer's buffer limit after 4,754 of them.
set port_hold [expr {0.02 * $clk_period}]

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
set_input_delay -clock clk -reference_pin $reference -min $port_hold $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $port_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min [expr {-$port_hold}] [all_outputs]

# socket_id and slice_id are static while out of reset, so no path from them is timed
set straps [get_ports -quiet {socket_id* slice_id*}]
if {[llength $straps] > 0} {
  set_false_path -from $straps
}
