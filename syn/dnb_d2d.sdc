# Timing constraints of dnb_d2d_top (either shipped configuration). ASAP7 time unit: ps.
# Four unrelated clocks, with literal periods (the flow reads the first -period for its
# mapping): link clock and AXI clock 500 MHz, APB clock and sideband clock 100 MHz.
create_clock -name lclk -period 2000 [get_ports lclk_i]
create_clock -name aclk -period 2000 [get_ports aclk_i]
create_clock -name pclk -period 10000 [get_ports pclk_i]
create_clock -name sbclk -period 10000 [get_ports sbclk_i]
set lclk_period 2000
set aclk_period 2000
set pclk_period 10000
set sbclk_period 10000

# Input and output delays. Maximum: 30% of the period on each side leaves 40% for the logic at
# the port. Minimum: 0 ps on each side, so hold is checked at every port: an input may change at
# the clock edge itself (no credit for the neighbouring flop's clock-to-output), and an output
# must hold its value until the edge at the neighbouring flop (its hold time taken as 0 ps).
proc dnb_io_delays {clk period ports_in ports_out} {
  set d [expr {0.3 * $period}]
  if {[llength $ports_in] > 0} {
    set_input_delay -max $d -clock $clk $ports_in
    set_input_delay -min 0 -clock $clk $ports_in
  }
  if {[llength $ports_out] > 0} {
    set_output_delay -max $d -clock $clk $ports_out
    set_output_delay -min 0 -clock $clk $ports_out
  }
}

dnb_io_delays lclk $lclk_period \
  [concat [get_ports lrst_ni] [get_ports -filter "direction == input" {fe_rx_* fe_pll_lock_i}]] \
  [get_ports -filter "direction == output" {fe_tx_* fe_rx_* fe_rate_o}]
dnb_io_delays aclk $aclk_period \
  [concat [get_ports arst_ni] \
     [get_ports -filter "direction == input" {s_axi_* m_axi_* s_axis_* m_axis_*}]] \
  [get_ports -filter "direction == output" {s_axi_* m_axi_* s_axis_* m_axis_*}]
dnb_io_delays pclk $pclk_period \
  [concat [get_ports prst_ni] [get_ports paddr] [get_ports psel] [get_ports penable] \
     [get_ports pwrite] [get_ports pwdata] [get_ports pstrb] [get_ports pprot]] \
  [concat [get_ports prdata] [get_ports pready] [get_ports pslverr] [get_ports irq_o]]
dnb_io_delays sbclk $sbclk_period \
  [concat [get_ports sbrst_ni] [get_ports fe_sb_rx_*]] \
  [get_ports fe_sb_tx_*]

# Reset requests. Each reset port drives only the data input of the first flop of a reset
# synchronizer (dnb_reset_sync, the top level's u_lrst, u_lrst_a, u_arst, u_arst_l, u_prst and
# u_sbrst), whose request may come at any time (integration section, resets): those inputs are
# asynchronous, and the paths into them are false. The synchronized resets leave the chains'
# last flops and are timed as ordinary paths of their clocks.
set dnb_reset_sync_first [get_cells -quiet -hierarchical \
  {u_lrst*sync_q?0?* u_arst*sync_q?0?* u_prst*sync_q?0?* u_sbrst*sync_q?0?*}]
if {[llength $dnb_reset_sync_first] != 6} {
  error "dnb_d2d.sdc: expected the first flops of 6 reset synchronizers, found\
    [llength $dnb_reset_sync_first]"
}
set_false_path -to $dnb_reset_sync_first

# Clock domain crossings. The clocks are not declared asynchronous as a group: that would make
# every crossing path false, and a crossing that skips the common cells would go unseen.
# Instead each kind of crossing path is bounded with set_max_delay on its data path only (no
# clock latency or edge relation between unrelated clocks; -ignore_clock_latency is OpenSTA's
# and OpenROAD's form of -datapath_only, which they do not accept), and any other path between
# two clocks stays timed as a synchronous path, so it shows in the report.
#
# The crossing cells are found by the names of their registers, which hold in the flat and the
# hierarchical netlist of either configuration (a name's brackets are matched with ?). A bound
# applies only to the paths launched by another clock than the one of the crossing register
# (dnb_bound_crossings): a path from the register's own clock, such as the synchronous reset
# of a synchronizer chain or the enable of a handshake's data register, is an ordinary path of
# that clock and is timed at its period. Each bound is 2,000 ps, the shortest period of the
# design: one cycle of the faster clock at either end of every crossing (the 500 MHz link or
# AXI clock; the APB and sideband clocks cross only to a 500 MHz clock).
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

# Bounds the crossing paths at crossing registers: side "to" bounds the paths from every other
# clock into the registers (they capture), side "from" the paths from the registers (they
# launch) to every other clock.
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

# 1. Synchronizer inputs (the first flop, sync_q[0], of every dnb_tech_sync; at the reset
#    synchronizers the false path above outranks the bound): the gray pointers of the asynchronous FIFOs, the resets they
#    exchange, the request, acknowledge and toggle flags of the handshake and pulse crossings,
#    and level signals (link up). The bound keeps the bits of one gray pointer within one cycle
#    of each other, so a synchronized pointer is never more than one step behind and never a
#    mix of two non-adjacent values.
set dnb_sync_first [get_cells -quiet -hierarchical "*sync_q?0?*"]
if {[llength $dnb_sync_first] > 0} {
  dnb_bound_crossings $dnb_sync_first to $dnb_crossing_bound
}

# 2. FIFO storage read paths: where a two-clock RAM is kept as flops (g_array.mem_q of
#    dnb_tech_ram_2p_2clk: the small sideband FIFOs), its read register takes the word from
#    flops of the write clock. A FIFO reads a word only after its write pointer has crossed
#    (at least SYNC_STAGES read cycles after the write), so the word is stable when it is
#    read; the bound keeps the path within one cycle. In the register-file macros (the
#    protocol crossings) the crossing is inside the macro and no path crosses. The storage
#    flops are the start points; the one-clock RAMs' flops have no path to another clock.
set dnb_storage [get_cells -quiet -hierarchical "*g_array.mem_q*"]
if {[llength $dnb_storage] > 0} {
  dnb_bound_crossings $dnb_storage from $dnb_crossing_bound
}

# 3. Handshake data (the destination data register of dnb_handshake_sync): it copies the
#    source's held value only after the synchronized request, at least STAGES destination
#    cycles after the value was registered; the bound keeps the path well inside that.
set dnb_handshake_data [get_cells -quiet -hierarchical "*dst_data_?*"]
if {[llength $dnb_handshake_data] > 0} {
  dnb_bound_crossings $dnb_handshake_data to $dnb_crossing_bound
}

# 4. Request and response data of the APB crossing (dnb_req_rsp_sync in dnb_regs_apb): each
#    side copies the other's held register only after the synchronized request or
#    acknowledge, at least STAGES cycles after it was loaded, as in 3. The copies drive the
#    cell's output ports, whose names the netlist keeps for them.
set dnb_req_rsp_data [get_cells -quiet -hierarchical \
  "*u_apb.u_sync.dst_req_o* *u_apb.u_sync.src_rsp_o*"]
if {[llength $dnb_req_rsp_data] > 0} {
  dnb_bound_crossings $dnb_req_rsp_data to $dnb_crossing_bound
}
