# ============================================================================
# timing.tcl : corner timing, latches and loops of one run
# ============================================================================

source [file join [file dirname [info script]] worst_path.tcl]
source $::env(SCRIPTS_DIR)/load.tcl

set stage    [expr {[info exists ::env(MME_STAGE)] ? $::env(MME_STAGE) : "synth"}]
set summary  $::env(REPORTS_DIR)/mme_${stage}_timing.txt
set detail   $::env(REPORTS_DIR)/mme_${stage}_paths.rpt
set failures 0

if {$stage eq "synth"} {
  # Setup is timed at the slow corner only. OpenSTA keeps an arrival tag per
  # input port and corner, and on units with ten thousand input bits a
  # second corner makes the search run for tens of minutes.
  set ::env(CORNERS) WC
  load_design 1_synth.odb 1_synth.sdc
  # The reset net has no buffer tree before placement, so recovery and
  # removal checks wait for the layout run.
  set sta_recovery_removal_checks_enabled 0
  # Gates keep the sizes and buffers that abc gave them. repair_design found
  # nothing to fix here and stalled the later search on units with macros.
  set corners {WC}
  set checks  {max}
} else {
  load_design 6_final.odb 6_final.sdc
  # The flow writes its constraints with an ideal clock and sets the built
  # tree propagated in each step after clock tree synthesis, so this run
  # does the same.
  set_propagated_clock [all_clocks]
  # A routed run without extracted parasitics is not timed, because a
  # global-route estimate would stand in for the routed wires.
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    puts "FAIL: no extracted parasitics in $spef"
    exit 1
  }
  set sta_recovery_removal_checks_enabled 1
  set corners {WC BC}
  # Read without a corner, the parasitics do not fully annotate the fast
  # corner, so they are read once per corner.
  foreach corner $corners {
    read_spef -corner $corner $spef
  }
  set checks  {max min}
}

set out [open $summary w]

# ============================================================================
# Cells
# ============================================================================

set cells   [get_cells *]
set flops   [llength [all_registers -cells -edge_triggered]]
set latches 0
set macros  0
foreach cell $cells {
  set master [get_property $cell ref_name]
  if {[string match {DHLx*} $master] || [string match {DLLx*} $master]} {
    incr latches
  }
  if {[string match {fake*} $master]} {
    incr macros
  }
}
puts $out [format "%-24s %s" cells [llength $cells]]
puts $out [format "%-24s %s" flops $flops]
puts $out [format "%-24s %s" macros $macros]
puts $out [format "%-24s %s" latches $latches]
if {$latches > 0} {
  incr failures
}

# ============================================================================
# Area
# ============================================================================

# Filler cells are left out of the cell area, so utilization is that of the
# placed logic, tap cells and macros in the core.
if {$stage ne "synth"} {
  set block      [ord::get_db_block]
  set dbu        [$block getDbUnitsPerMicron]
  set cell_area  0.0
  set macro_area 0.0
  set logic      0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set type   [$master getType]
    set area   [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    if {[$master isBlock]} {
      set macro_area [expr {$macro_area + $area}]
    } elseif {$type ne "CORE_SPACER"} {
      set cell_area [expr {$cell_area + $area}]
      if {$type ne "CORE_WELLTAP" && ![string match ENDCAP* $type]} {
        incr logic
      }
    }
  }
  set die       [$block getDieArea]
  set core      [$block getCoreArea]
  set die_area  [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
  set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
  puts $out [format "%-24s %s" "standard cells" $logic]
  puts $out [format "%-24s %.1f x %.1f um" "die size" \
    [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
  puts $out [format "%-24s %.1f um2" "die area" $die_area]
  puts $out [format "%-24s %.1f um2" "core area" $core_area]
  puts $out [format "%-24s %.1f um2" "cell area" $cell_area]
  puts $out [format "%-24s %.1f um2" "macro area" $macro_area]
  puts $out [format "%-24s %.1f %%" "utilization" \
    [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
}

# ============================================================================
# Router violations
# ============================================================================

if {$stage ne "synth"} {
  set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
  if {[file exists $drc_report]} {
    set violations [regexp -all -line {^\s*violation type:} [exec cat $drc_report]]
  } else {
    set violations "no report"
    incr failures
  }
  puts $out [format "%-24s %s" "router violations" $violations]
  if {$violations ne "0"} {
    incr failures
  }
}

# ============================================================================
# Unrouted nets
# ============================================================================

# A signal net with two or more terminals and no routed wire is unrouted.
if {$stage ne "synth"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $out [format "%-24s %s" "unrouted nets" $unrouted]
  if {$unrouted > 0} {
    incr failures
  }
}

# ============================================================================
# Worst paths per corner
# ============================================================================

# Prints the slack, ends and logic levels of a path end and returns its slack.
proc put_path {out label end} {
  set pins [[$end path] pins]
  # a register launch starts at its clock pin, not at the clock port
  while {[llength $pins] > 1 && [sta::is_clock [lindex $pins end-1]]} {
    set pins [lrange $pins 0 end-1]
  }
  set names {}
  foreach pin [lrange $pins 1 end-1] {
    set inst [$pin instance]
    if {$inst ne "NULL" && [lsearch -exact $names [get_full_name $inst]] < 0} {
      lappend names [get_full_name $inst]
    }
  }
  # the launching flop is not a logic level
  set launch [[lindex $pins end] instance]
  if {$launch ne "NULL"} {
    set names [lsearch -all -inline -not -exact $names [get_full_name $launch]]
  }
  set slack [sta::time_sta_ui [$end slack]]
  puts $out [format "%-24s %.1f ps" "$label slack" $slack]
  puts $out [format "%-24s %s" "$label from" [get_full_name [lindex $pins end]]]
  puts $out [format "%-24s %s" "$label to" [get_full_name [$end pin]]]
  puts $out [format "%-24s %s" "$label levels" [llength $names]]
  return $slack
}

set report [open $detail w]
close $report

# A build with no asynchronously reset flop has no recovery or removal check.
set reset_pins [llength [all_registers -async_pins]]

foreach corner $corners {
  foreach check $checks {
    set worst [worst_path_ends $check $corner]

    if {![dict exists $worst clock]} {
      puts $out [format "%-24s no constrained path" "$corner $check"]
      incr failures
    } elseif {[put_path $out "$corner $check" [dict get $worst clock]] < 0} {
      incr failures
    }

    set reset_check [dict get {max recovery min removal} $check]
    if {!$sta_recovery_removal_checks_enabled} {
      puts $out [format "%-24s not timed before placement" "$corner $reset_check"]
    } elseif {[dict exists $worst reset]} {
      if {[put_path $out "$corner $reset_check" [dict get $worst reset]] < 0} {
        incr failures
      }
    } elseif {$reset_pins == 0} {
      puts $out [format "%-24s none, no reset flops" "$corner $reset_check"]
    } else {
      puts $out [format "%-24s no constrained path" "$corner $reset_check"]
      incr failures
    }

    report_checks -path_delay $check -corner $corner -group_path_count 20 \
      -format end >> $detail
    report_checks -path_delay $check -corner $corner -fields {fanout} \
      -digits 1 >> $detail
  }
  if {$stage ne "synth"} {
    report_clock_skew -corner $corner -digits 1 >> $detail
  }
}

# ============================================================================
# Combinational loops
# ============================================================================

set loop_report $::env(REPORTS_DIR)/mme_${stage}_loops.rpt
check_setup -verbose -loops > $loop_report
set loops [regexp -all -line {^\S} [exec cat $loop_report]]
puts $out [format "%-24s %s" "loop report lines" $loops]
if {$loops > 0} {
  incr failures
}

# ============================================================================
# Interface netlist
# ============================================================================

# The linked netlists of every unit do not fit in the memory at hand, so the
# whole design is timed from each unit's interface logic. Paths between
# registers of the unit are timed here with the ports set false, and every
# cell on a path from a data input or to an output is kept, together with
# the cells its nets drive, so that every net keeps its load. The reset
# input is left out, because it reaches every register and is not timed
# before placement.
if {$stage eq "synth"} {
  set_false_path -from [all_inputs -no_clocks]
  set_false_path -to [all_outputs]
  set worst [worst_path_ends max WC]
  if {![dict exists $worst clock]} {
    puts $out [format "%-24s no constrained path" "internal slack"]
    incr failures
  } else {
    set end [dict get $worst clock]
    set pins [[$end path] pins]
    while {[llength $pins] > 1 && [sta::is_clock [lindex $pins end-1]]} {
      set pins [lrange $pins 0 end-1]
    }
    puts $out [format "%-24s %.1f ps" "internal slack" [sta::time_sta_ui [$end slack]]]
    puts $out [format "%-24s %s" "internal from" [get_full_name [lindex $pins end]]]
    puts $out [format "%-24s %s" "internal to" [get_full_name [$end pin]]]
  }

  set inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[get_full_name $port] ne "rst_ni"} {
      lappend inputs $port
    }
  }
  set keep [dict create]
  foreach inst [concat [get_fanout -from $inputs -flat -only_cells] \
      [get_fanin -to [all_outputs] -flat -only_cells]] {
    set db_inst [sta::sta_to_db_inst $inst]
    if {$db_inst ne "NULL"} {
      dict set keep [$db_inst getName] $db_inst
    }
  }
  foreach db_inst [dict values $keep] {
    foreach iterm [$db_inst getITerms] {
      set net [$iterm getNet]
      if {$net eq "NULL" || [$iterm getIoType] ne "OUTPUT"} {
        continue
      }
      foreach load [$net getITerms] {
        dict set keep [[$load getInst] getName] [$load getInst]
      }
    }
  }
  foreach inst [[ord::get_db_block] getInsts] {
    if {![dict exists $keep [$inst getName]]} {
      odb::dbInst_destroy $inst
    }
  }
  write_verilog $::env(RESULTS_DIR)/mme_interface.v
  puts $out [format "%-24s %s" "interface cells" [dict size $keep]]
}

puts $out [format "%-24s %s" result [expr {$failures ? "FAIL" : "PASS"}]]
close $out
puts [exec cat $summary]
