# ============================================================================
# top_timing.tcl : slow-corner timing of mme_top from unit interfaces
# ============================================================================

source [file join [file dirname [info script]] worst_path.tcl]

set started  [clock seconds]
set summary  $::env(MME_REPORTS)/mme_synth_timing.txt
set detail   $::env(MME_REPORTS)/mme_synth_paths.rpt
set failures 0

# ============================================================================
# Netlists
# ============================================================================

# Yosys writes the parameter values of black-box instances, which the
# netlist reader does not accept, so the top's netlist is read from a copy
# without them.
set file [open $::env(MME_TOP_NETLIST)]
set text [read $file]
close $file
regsub -all {#\((\s*\.\w+\([^()]*\),?)*\s*\)\s*} $text {} text
if {[string first "#(" $text] >= 0} {
  puts "FAIL: parameters left in $::env(MME_TOP_NETLIST)"
  exit 1
}
set shell $::env(MME_REPORTS)/mme_top_shell.v
set file [open $shell w]
puts -nonewline $file $text
close $file

# Each unit's interface netlist holds one module, so a module defined twice
# means two netlists of one unit.
set netlists [concat [list $shell] $::env(MME_UNIT_NETLISTS)]
set twice [exec sh -c "grep -h '^module ' $netlists | awk '{print \$2}' | sort | uniq -d"]
if {$twice ne ""} {
  puts "FAIL: modules defined twice: $twice"
  exit 1
}

# Cell counts and paths between registers of each unit come from the unit's
# own timing summary.
set totals  [dict create cells 0 flops 0 macros 0 latches 0]
set inside  {}
foreach unit $::env(MME_UNITS) report $::env(MME_UNIT_SUMMARIES) {
  if {![file exists $report]} {
    puts "FAIL: no timing summary of mme_$unit in $report"
    exit 1
  }
  set found [dict create]
  foreach line [split [exec cat $report] \n] {
    if {[regexp {^(cells|flops|macros|latches)\s+(\d+)$} $line -> key value]} {
      dict incr totals $key $value
      dict set found $key 1
    } elseif {[regexp {^internal slack\s+(-?[\d.]+) ps$} $line -> value]} {
      dict set found slack $value
    } elseif {[regexp {^internal (from|to)\s+(\S+)$} $line -> key value]} {
      dict set found $key u_$unit/$value
    }
  }
  foreach key {cells flops macros latches slack from to} {
    if {![dict exists $found $key]} {
      puts "FAIL: no $key line in $report, run make synth UNIT=$unit again"
      exit 1
    }
  }
  lappend inside [list [dict get $found slack] [dict get $found from] [dict get $found to]]
}
set inside [lindex [lsort -real -index 0 $inside] 0]

define_corners WC
foreach lib $::env(MME_LIBS) {
  read_liberty -corner WC $lib
}
foreach netlist $netlists {
  read_verilog $netlist
}
link_design -no_black_boxes mme_top
read_sdc $::env(MME_SDC)
# The reset net has no buffer tree before placement.
set sta_recovery_removal_checks_enabled 0

set out [open $summary w]
set report [open $detail w]
close $report

# ============================================================================
# Cells
# ============================================================================

# the top's own cells, which are not in any unit
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    dict incr totals cells
    if {[string match {DFF*} [get_property $cell ref_name]]} {
      dict incr totals flops
    }
  }
}
foreach key {cells flops macros latches} {
  puts $out [format "%-24s %s" $key [dict get $totals $key]]
}
if {[dict get $totals latches] > 0} {
  incr failures
}

# ============================================================================
# Paths
# ============================================================================

# A unit is the first level of the name of a leaf pin's cell. Ports and the
# top's own cells count as the top.
proc unit_of {pin} {
  set name [get_full_name [$pin instance]]
  set slash [string first / $name]
  return [expr {$slash > 0 ? [string range $name 0 [expr {$slash - 1}]] : "top"}]
}

# leaf pins of a path from its start, the launching clock pin first
proc path_pins {end} {
  set pins [[$end path] pins]
  while {[llength $pins] > 1 && [sta::is_clock [lindex $pins end-1]]} {
    set pins [lrange $pins 0 end-1]
  }
  return [lreverse $pins]
}

proc path_units {pins} {
  set units {}
  foreach pin $pins {
    set unit [unit_of $pin]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return $units
}

# ============================================================================
# Worst path
# ============================================================================

# The worst path of the whole design is the worse of the linked interface
# logic's worst path and the worst path between registers of one unit.
set worst [worst_path_ends max WC]
if {![dict exists $worst clock]} {
  puts $out [format "%-24s no constrained path" "WC max"]
  incr failures
} else {
  set end    [dict get $worst clock]
  set pins   [path_pins $end]
  set linked [list [sta::time_sta_ui [$end slack]] [get_full_name [lindex $pins 0]] \
    [get_full_name [$end pin]]]
  set worst  [lindex [lsort -real -index 0 [list $linked $inside]] 0]
  puts $out [format "%-24s %.1f ps" "WC max slack" [lindex $worst 0]]
  puts $out [format "%-24s %s" "WC max from" [lindex $worst 1]]
  puts $out [format "%-24s %s" "WC max to" [lindex $worst 2]]
  puts $out [format "%-24s %.1f ps" "interface slack" [lindex $linked 0]]
  puts $out [format "%-24s %.1f ps" "internal slack" [lindex $inside 0]]
  if {[lindex $worst 0] < 0} {
    incr failures
  }
  report_checks -path_delay max -corner WC -group_path_count 20 -format end >> $detail
  report_checks -path_delay max -corner WC -fields {fanout} -digits 1 >> $detail
}
puts $out [format "%-24s not timed before placement" "WC recovery"]

# ============================================================================
# Paths between units
# ============================================================================

# Every path between units passes a leaf load in one unit of a net driven
# from another, and every path through such a load crosses units, so the
# worst of their slacks is that of the paths between units.
set crossing {}
set nets 0
foreach net [get_nets *] {
  set loads {}
  set driver ""
  set iter [$net connected_pin_iterator]
  while {[$iter has_next]} {
    set pin [$iter next]
    set direction [get_property $pin direction]
    if {[$pin is_top_level_port]} {
      if {$direction eq "input"} {
        set driver $pin
      }
    } elseif {[get_property $pin is_hierarchical]} {
      continue
    } elseif {$direction eq "output"} {
      set driver $pin
    } elseif {$direction eq "input" && ![sta::is_clock $pin]} {
      lappend loads $pin
    }
  }
  $iter finish
  if {$driver eq ""} {
    continue
  }
  set counted 0
  foreach pin $loads {
    set slack [get_property $pin slack_max]
    if {[unit_of $pin] ne [unit_of $driver] && $slack < 1e30} {
      lappend crossing [list $slack $pin]
      set counted 1
    }
  }
  incr nets $counted
}

set crossing [lsort -real -index 0 $crossing]
set failing  0
foreach load $crossing {
  if {[lindex $load 0] < 0} {
    incr failing
  }
}

if {[llength $crossing] == 0} {
  puts $out [format "%-24s none found" "between units slack"]
  incr failures
} else {
  puts $out [format "%-24s %.1f ps" "between units slack" [lindex $crossing 0 0]]
  if {$failing > 0} {
    incr failures
  }
}

# The worst path through each of the worst loads, one per endpoint.
set ends  {}
set shown 0
foreach load [lrange $crossing 0 39] {
  if {$shown == 5} {
    break
  }
  set worst [worst_path_ends max WC -through [lindex $load 1]]
  if {![dict exists $worst clock]} {
    puts $out [format "%-24s no path through %s" "between units" \
      [get_full_name [lindex $load 1]]]
    incr failures
    continue
  }
  set end [dict get $worst clock]
  set to  [get_full_name [$end pin]]
  if {[lsearch -exact $ends $to] >= 0} {
    continue
  }
  lappend ends $to
  incr shown
  set pins [path_pins $end]
  puts $out [format "%-24s %.1f ps %s from %s to %s" "between units $shown" \
    [sta::time_sta_ui [$end slack]] [join [path_units $pins] " > "] \
    [get_full_name [lindex $pins 0]] $to]
  report_checks -path_delay max -corner WC -through [lindex $load 1] -fields {fanout} \
    -digits 1 >> $detail
}
puts $out [format "%-24s %s loads of %s nets, %s below zero" "paths between units" \
  [llength $crossing] $nets $failing]

# ============================================================================
# Combinational loops
# ============================================================================

set loop_report $::env(MME_REPORTS)/mme_synth_loops.rpt
check_setup -verbose -loops > $loop_report
set loops [regexp -all -line {^\S} [exec cat $loop_report]]
puts $out [format "%-24s %s" "loop report lines" $loops]
if {$loops > 0} {
  incr failures
}

# ============================================================================
# Run
# ============================================================================

puts $out [format "%-24s %s" "interface cells" [sta::network_leaf_instance_count]]
set status [exec cat /proc/[pid]/status]
regexp {VmHWM:\s+(\d+) kB} $status -> peak
puts $out [format "%-24s %s s" "run time" [expr {[clock seconds] - $started}]]
puts $out [format "%-24s %.2f GB" "peak memory" [expr {$peak / 1048576.0}]]
puts $out [format "%-24s %s" result [expr {$failures ? "FAIL" : "PASS"}]]
close $out
puts [exec cat $summary]
