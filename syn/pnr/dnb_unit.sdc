# Timing constraints of one unit laid out alone (make pnr), at RF-control. ASAP7 time unit: ps.
# The unit is the environment's DNB_UNIT (syn/pnr/config.mk exports it); its synthesis top
# dnb_<unit>_syn_top has flat ports. The clocks are the top level's (link and AXI 500 MHz,
# APB and sideband 100 MHz); syn/pnr/config.mk gives the mapping's clock period (2,000 ps,
# every unit has a 500 MHz clock). Every port except the clocks has an input or output delay: the ports of a unit's
# second clock domain are listed by name pattern below, every other port is in its first.
#
# Port delays, as at the top level: maximum 30% of the period on each side, minimum 0 ps. Inside
# the design a unit port is driven from or captured by a neighbour's logic; the 30% assumes
# the neighbour takes at most that share of the cycle on its side, leaving 40% for the unit's
# own logic at the port (and for a path straight through the unit from an input to an output).
# The minimum checks hold at every port: an input may change at the clock edge itself (no
# credit for the neighbour's clock-to-output), and an output must hold until the edge at the
# neighbour's flop (its hold time taken as 0 ps).
set dnb_unit $::env(DNB_UNIT)

# unit: {clock port period {second-domain port patterns}} per clock, the first the main one.
set dnb_unit_clocks [dict create \
  ltsm {lclk clk_i 2000 {}} \
  phy {lclk clk_i 2000 {}} \
  adapter {lclk clk_i 2000 {}} \
  prot_tracker {aclk clk_i 2000 {}} \
  regs {lclk lclk_i 2000 {} pclk pclk_i 10000 {prst_ni apb_* irq_o}} \
  sb_ctrl {lclk clk_i 2000 {} sbclk sb_clk_i 10000 {sb_rst_ni fe_sb_*}} \
  prot_tx {lclk clk_l_i 2000 {} aclk clk_a_i 2000 \
    {rst_a_ni s_axi_* m_axi_* s_axis_* trk_* live_i hold_i w_open_o mgr_*}} \
  prot_rx {lclk clk_l_i 2000 {} aclk clk_a_i 2000 \
    {rst_a_ni s_axi_* m_axi_* m_axis_* trk_* w_open_i live_o hold_o mgr_*}}]
if {![dict exists $dnb_unit_clocks $dnb_unit]} {
  error "dnb_unit.sdc: no constraints for unit '$dnb_unit'"
}

# The unit's clocks only (a clock without its port would be a virtual clock).
foreach {cname cport per pats} [dict get $dnb_unit_clocks $dnb_unit] {
  create_clock -name $cname -period $per [get_ports $cport]
}

proc dnb_port_names {ports} {
  set names {}
  foreach p $ports {
    lappend names [get_name $p]
  }
  return $names
}

# The ports of each domain: the second domain's by pattern, the main domain's all others.
set dnb_clock_ports {}
foreach {clk port period patterns} [dict get $dnb_unit_clocks $dnb_unit] {
  lappend dnb_clock_ports $port
}
set dnb_taken {}
set dnb_spec [dict get $dnb_unit_clocks $dnb_unit]
# The second domain first, so that the main domain takes the ports left over.
for {set i [expr {[llength $dnb_spec] - 4}]} {$i >= 0} {incr i -4} {
  lassign [lrange $dnb_spec $i [expr {$i + 3}]] cname cport per pats
  if {[llength $pats] > 0} {
    set names [dnb_port_names [get_ports $pats]]
  } else {
    set names {}
    foreach n [dnb_port_names [get_ports *]] {
      if {[lsearch -exact $dnb_taken $n] < 0 && [lsearch -exact $dnb_clock_ports $n] < 0} {
        lappend names $n
      }
    }
  }
  if {[llength $names] == 0} {
    error "dnb_unit.sdc: no ports in the $cname domain of unit '$dnb_unit'"
  }
  set dnb_taken [concat $dnb_taken $names]
  set d [expr {0.3 * $per}]
  set ins [get_ports -quiet -filter "direction == input" $names]
  set outs [get_ports -quiet -filter "direction == output" $names]
  if {[llength $ins] > 0} {
    set_input_delay -max $d -clock $cname $ins
    set_input_delay -min 0 -clock $cname $ins
  }
  if {[llength $outs] > 0} {
    set_output_delay -max $d -clock $cname $outs
    set_output_delay -min 0 -clock $cname $outs
  }
}

# Clock domain crossings: the top level's bounds (integration section, "Timing constraints"),
# found by the same register names, each on the data path only and at 2,000 ps, one cycle of
# the faster clock at either end of every crossing, and each only on the paths launched by
# another clock than the crossing register's own: a path from the register's own clock (the
# synchronous reset of a synchronizer chain, a unit's reset port, the enable of a handshake's
# data register) is an ordinary path of that clock. Any other path between two clocks stays
# timed as a synchronous path. A unit has no reset synchronizer (the top level's are outside
# every unit): its reset ports are synchronous to their clocks.
set dnb_crossing_bound 2000

# The cells of a list that are registers of clock clk.
proc dnb_cells_of_clock {cells clk} {
  set names [dict create]
  foreach c $cells {
    dict set names [get_full_name $c] 1
  }
  set own {}
  foreach r [all_registers -clock $clk -cells] {
    if {[dict exists $names [get_full_name $r]]} {
      lappend own $r
    }
  }
  return $own
}

# Side "to": the paths from every other clock into the registers; "from": the paths from the
# registers to every other clock.
proc dnb_bound_crossings {cells side bound} {
  foreach clk [get_clocks *] {
    set own [dnb_cells_of_clock $cells $clk]
    if {[llength $own] == 0} {
      continue
    }
    foreach other [get_clocks *] {
      if {[get_full_name $other] eq [get_full_name $clk]} {
        continue
      }
      if {$side eq "to"} {
        set_max_delay -ignore_clock_latency $bound -from $other -to $own
      } else {
        set_max_delay -ignore_clock_latency $bound -from $own -to $other
      }
    }
  }
}

# Synchronizer inputs (first flop of every dnb_tech_sync).
set dnb_sync_first [get_cells -quiet -hierarchical "*sync_q?0?*"]
if {[llength $dnb_sync_first] > 0} {
  dnb_bound_crossings $dnb_sync_first to $dnb_crossing_bound
}
# Two-clock RAM storage kept as flops: read only after the write pointer has crossed.
set dnb_storage [get_cells -quiet -hierarchical "*g_array.mem_q*"]
if {[llength $dnb_storage] > 0} {
  dnb_bound_crossings $dnb_storage from $dnb_crossing_bound
}
# Handshake data: copied only after the synchronized request.
set dnb_handshake_data [get_cells -quiet -hierarchical "*dst_data_?*"]
if {[llength $dnb_handshake_data] > 0} {
  dnb_bound_crossings $dnb_handshake_data to $dnb_crossing_bound
}
# APB crossing request and response data: copied only after the synchronized handshake.
set dnb_req_rsp_data [get_cells -quiet -hierarchical \
  "*u_apb.u_sync.dst_req_o* *u_apb.u_sync.src_rsp_o*"]
if {[llength $dnb_req_rsp_data] > 0} {
  dnb_bound_crossings $dnb_req_rsp_data to $dnb_crossing_bound
}
