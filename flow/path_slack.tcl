# Each max-fanout violator of a finished layout: its net, fanout and limit, and
# the worst setup slack at the slow corner of a timing path through it, or, for a
# clock-tree net that no data path crosses, of the paths at the flops it drives.
# It loads the layout with the flow's own load script; an unparsed line fails.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

proc worst_slack { paths } {
  set worst none
  foreach path $paths {
    set slack [get_property $path slack]
    if { $worst == "none" || $slack < $worst } { set worst $slack }
  }
  if { $worst == "none" } { return none }
  return [format %.2f $worst]
}

sta::redirect_string_begin
report_check_types -max_fanout -violators
set table [sta::redirect_string_end]
set count 0
foreach line [split $table "\n"] {
  if { [regexp {^(\S+)\s+(\d+)\s+(\d+)\s+(-?\d+) \(VIOLATED\)$} $line -> pin limit fanout] } {
    set net [get_full_name [get_nets -of_objects [get_pins $pin]]]
    set through [worst_slack [find_timing_paths -through [get_pins $pin] -path_delay max -corner slow]]
    # A clock-tree net carries no data path: the paths that start or end at the
    # flops it clocks stand for it.
    set flops [get_cells -of_objects [get_pins -of_objects [get_nets $net] -filter "direction==input"]]
    # Each path list is read before the next search, which frees it.
    set launched [worst_slack [find_timing_paths -from $flops -path_delay max -corner slow]]
    set captured [worst_slack [find_timing_paths -to $flops -path_delay max -corner slow]]
    set clocked [lindex [lsort -real [lsearch -all -inline -not [list $launched $captured] none]] 0]
    if { $clocked == "" } { set clocked none }
    puts "fanout: net $net driver $pin fanout $fanout limit $limit\
      worst setup slack through $through, of the flops it drives $clocked"
    incr count
  } elseif { [regexp {VIOLATED} $line] } {
    puts "fanout: unparsed line: $line"
    exit 1
  }
}
puts "fanout: $count max-fanout violators, sta count [sta::max_fanout_violation_count]"
if { $count != [sta::max_fanout_violation_count] } { exit 1 }
