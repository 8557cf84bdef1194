# Timing of one routed unit per corner (make pnr runs it through the flow's "run" target after
# "finish", with the flow's environment): the final database and SDC, the parasitics the flow
# extracted from the routed layout (6_final.spef), propagated clocks, then per corner of
# CORNERS the worst and total negative setup slack, the worst hold slack and the number of
# endpoints violating each. Prints "CORNER <corner> <setup_ws> <setup_tns> <setup_count>
# <hold_ws> <hold_tns> <hold_count>" (ps) per corner, after "PARASITICS spef"; an error stops
# it. Then the routing check below.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "corners.tcl: no extracted parasitics $spef"
}
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $spef
}
puts "PARASITICS spef"
set_propagated_clock [all_clocks]

# Violating endpoints are counted over all corners together (the tool counts per check, not
# per corner); the worst and total slacks are per corner.
foreach corner $::env(CORNERS) {
  set row [list CORNER $corner]
  foreach minmax {-max -min} {
    lappend row [format %.1f [sta::worst_slack $minmax -corner $corner]]
    lappend row [format %.1f [sta::total_negative_slack $minmax -corner $corner]]
    lappend row [sta::endpoint_violation_count [string range $minmax 1 end]]
  }
  puts [join $row " "]
}

# Routing: every signal net with more than one pin (instance pins and ports) has a routed
# wire in the final database. Prints "NETS <signal nets with two or more pins> UNROUTED <n>"
# and the first few unrouted nets.
set dnb_nets 0
set dnb_unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr dnb_nets
  if {[$net getWire] eq "NULL"} {
    incr dnb_unrouted
    if {$dnb_unrouted <= 5} {
      puts "UNROUTED_NET [$net getName]"
    }
  }
}
puts "NETS $dnb_nets UNROUTED $dnb_unrouted"
