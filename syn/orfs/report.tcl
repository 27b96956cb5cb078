source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(MM_REPORT_STAGE)
if {$stage == "synth"} {
  # The floorplan step repairs setup over the whole netlist, which takes hours at full size, so the
  # synthesis figures come straight from the mapped netlist.
  load_design 1_synth.odb 1_synth.sdc

  # Slew and capacitance repair only, so that a driver of many loads is sized as it would be after
  # placement. Setup repair is left out because it runs for hours at full size.
  repair_design
} else {
  load_design 6_final.odb 6_1_fill.sdc
  set_propagated_clock [get_clocks clk]
  if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    puts "no extracted parasitics, estimating from global routes"
    estimate_parasitics -global_routing
  }
}

set block [ord::get_db_block]
set failures 0

# CELL COUNT
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
  }
}
puts "design $::env(DESIGN_NAME) cells $cells macros $macros"

# WORST PATH PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes [get_scenes $corner] \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "$corner $check slack none"
      continue
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
    puts [format "%s %s slack %.1f ps from %s to %s" $corner $check $slack $from $to]
    # The synth stage has no clock tree, so only its setup slack at the slow corner counts.
    if {$slack < 0 && ($stage != "synth" || ($check == "setup" && $corner == "WC"))} {
      incr failures
    }
  }
}

if {$stage == "synth"} {
  foreach corner $::env(CORNERS) {
    report_checks -path_delay max -scenes [get_scenes $corner] -group_path_count 20 \
      -format end > $::env(REPORTS_DIR)/mm_synth_paths_$corner.rpt
  }
  report_checks -path_delay max -scenes [get_scenes WC] -fields {fanout} \
    > $::env(REPORTS_DIR)/mm_synth_worst.rpt
  if {$failures > 0} {
    puts "SYNTH TIMING FAILED"
    exit 1
  }
  puts "SYNTH TIMING PASSED"
  exit 0
}

# PORT HOLD
# The virtual port clock stands for the tree of a neighbour. Hold at the ports is checked again with
# its latency moved to the fastest clock pin of this block for inputs and to the slowest one for
# outputs, so that a neighbour clocked like any flop here is covered.
set fastest ""
set slowest ""
foreach pin [all_registers -clock_pins] {
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if {$fastest == "" || $early < $fastest} {
    set fastest $early
  }
  if {$slowest == "" || $late > $slowest} {
    set slowest $late
  }
}
foreach {ports latency} [list inputs $fastest outputs $slowest] {
  set_clock_latency -source $latency [get_clocks clk_ports]
  foreach corner $::env(CORNERS) {
    if {$ports == "inputs"} {
      set paths [find_timing_paths -path_delay min -from [all_inputs -no_clocks] \
        -scenes [get_scenes $corner] -sort_by_slack]
    } else {
      set paths [find_timing_paths -path_delay min -to [all_outputs] \
        -scenes [get_scenes $corner] -sort_by_slack]
    }
    if {[llength $paths] == 0} {
      puts "$corner port hold at $ports none"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "%s port hold at %s with the port clock at %.1f ps, slack %.1f ps" \
      $corner $ports $latency $slack]
    if {$slack < 0} {
      incr failures
    }
  }
}

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] == "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts "unrouted nets $unrouted"
if {$unrouted > 0} {
  incr failures
}

# A missing router report means detailed routing never ran, so it counts as a failure.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set drc_channel [open $drc_file r]
  set violations [regexp -all -line {violation type} [read $drc_channel]]
  close $drc_channel
  puts "router DRC violations $violations"
  if {$violations > 0} {
    incr failures
  }
} else {
  puts "router DRC report missing"
  incr failures
}

foreach corner $::env(CORNERS) {
  report_checks -path_delay min_max -scenes [get_scenes $corner] -format end \
    -group_path_count 20 > $::env(REPORTS_DIR)/mm_route_paths_$corner.rpt
}

if {$failures > 0} {
  puts "FLOW CHECKS FAILED ($failures)"
  exit 1
}
puts "FLOW CHECKS PASSED"
