source $::env(SCRIPTS_DIR)/load.tcl

# synthesis is timed with ideal clocks and no wires, the final layout with propagated clocks and extraction
if {$::env(KMR_STAGE) eq "final"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
} else {
  load_design 1_synth.odb 1_synth.sdc
}

set report $::env(WORK_HOME)/timing.rpt
set summary "unit $::env(DESIGN_NAME) stage $::env(KMR_STAGE)"
set file [open $report w]
puts $file "$summary, times in ps"
close $file

# combinational cells from start to end point, buffers and inverters included, and the
# launching register's own output left out
proc data_pins {path} {
  set pins [lreverse [$path pins]]
  return [lrange $pins [lsearch -exact $pins [[$path start_path] pin]] end]
}

proc logic_depth {pins} {
  set depth [expr {[get_property [lindex $pins 0] is_port] ? 0 : -1}]
  foreach pin $pins {
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
      incr depth
    }
  }
  return $depth
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
      -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint]
    if {[llength $ends] == 0} {
      error "no constrained $check path at $corner"
    }
    set worst [sta::format_time [[lindex $ends 0] slack] 1]
    append summary " $check.$corner $worst"

    set file [open $report a]
    puts $file "\n$check at $corner, worst endpoints (slack ps, logic depth, start point, end point)"
    foreach end $ends {
      set pins [data_pins [$end path]]
      puts $file [format "%10s %4d  %s  %s" [sta::format_time [$end slack] 1] [logic_depth $pins] \
        [get_full_name [lindex $pins 0]] [get_full_name [lindex $pins end]]]
    }
    close $file
    report_checks -corner $corner -path_delay $delay -fields {fanout cap slew} -digits 1 >> $report
  }
}

# worst setup slack of each kind of path, because a path through the unit from an input to an output
# has no budget of its own
set kinds [list \
  input-output [all_inputs -no_clocks] [all_outputs] \
  input-register [all_inputs -no_clocks] [all_registers -data_pins] \
  register-output [all_registers -clock_pins] [all_outputs] \
  register-register [all_registers -clock_pins] [all_registers -data_pins]]
set file [open $report a]
puts $file "\nsetup at WC by kind of path (slack ps)"
foreach {kind from to} $kinds {
  set paths [find_timing_paths -corner WC -path_delay max -from $from -to $to -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $file [format "%18s  none" $kind]
  } else {
    puts $file [format "%18s  %s" $kind [sta::format_time [[lindex $paths 0] slack] 1]]
  }
}
close $file

# cell count, macros apart and fillers and well taps left out
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
  }
}
append summary " cells $cells macros $macros"

# every signal net with two or more pins must carry routing
if {$::env(KMR_STAGE) eq "final"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  append summary " unrouted $unrouted"
}

set file [open $report a]
puts $file "\n$summary"
close $file
puts $summary
