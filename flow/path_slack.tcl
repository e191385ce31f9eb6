# Figures of a finished layout that the final report does not break out: signal
# nets with two or more pins and no wire; the worst setup (slow) and hold (fast)
# slack of the paths from the inputs and to the outputs; each max-fanout violator
# with the worst slow setup slack of a path through it, or, for a clock-tree net,
# of the paths at the flops it drives. An unrouted net or an unparsed line fails.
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

# Routing: every net that connects two or more pins has a wire.
set nets 0
set unwired 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } { continue }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
  incr nets
  if { [$net getWire] == "NULL" } { incr unwired }
}
puts "routing: $nets signal nets of two or more pins, $unwired without a wire"
if { $unwired != 0 } { exit 1 }

# Port paths: both checks at both ends of the block, each of which must exist.
foreach {label kind corner} {setup max slow hold min fast} {
  set from_inputs [worst_slack [find_timing_paths -from [all_inputs -no_clocks] -path_delay $kind -corner $corner]]
  set to_outputs [worst_slack [find_timing_paths -to [all_outputs] -path_delay $kind -corner $corner]]
  puts "ports: worst $label slack, $corner corner, from inputs $from_inputs ns, to outputs $to_outputs ns"
  if { $from_inputs == "none" || $to_outputs == "none" } { exit 1 }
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
