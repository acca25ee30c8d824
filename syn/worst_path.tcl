# ============================================================================
# worst_path.tcl : worst clock and reset path ends of a corner
# ============================================================================

# Returns a dict holding the worst clock path end (key clock) and the worst
# recovery or removal end (key reset) found, with args passed on to
# find_timing_paths. OpenSTA returns one end per path group in group order,
# and the asynchronous group of recovery and removal comes ahead of the clock
# groups, so the ends are sorted by slack and told apart by check role.
# A group_path group can hold both kinds, and only its worst end is
# returned, so the constraints must not define one.
proc worst_path_ends {min_max corner args} {
  if {[llength [sta::group_path_names]] > 0} {
    error "group_path groups [sta::group_path_names] hide path ends"
  }
  set worst [dict create]
  foreach end [find_timing_paths -path_delay $min_max -corner $corner \
      -sort_by_slack -group_path_count 1 {*}$args] {
    if {[$end is_unconstrained]} {
      continue
    }
    set kind [expr {[$end check_role] in {recovery removal} ? "reset" : "clock"}]
    if {![dict exists $worst $kind]} {
      dict set worst $kind $end
    }
  }
  return $worst
}
