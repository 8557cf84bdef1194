# Timing constraints of dnb_d2d_top (either shipped configuration). ASAP7 time unit: ps.
# Four asynchronous clocks; every port has a delay against its own clock; paths between the
# clock groups end in the common cells' synchronizers, so the groups are declared asynchronous.
set lclk_period 2000
set aclk_period 2000
set pclk_period 10000
set sbclk_period 10000

create_clock -name lclk -period $lclk_period [get_ports lclk_i]
create_clock -name aclk -period $aclk_period [get_ports aclk_i]
create_clock -name pclk -period $pclk_period [get_ports pclk_i]
create_clock -name sbclk -period $sbclk_period [get_ports sbclk_i]
set_clock_groups -asynchronous -group {lclk} -group {aclk} -group {pclk} -group {sbclk}

# Input and output delays: 30% of the period on each side leaves 40% for the logic at the port.
proc dnb_io_delays {clk period ports_in ports_out} {
  set d [expr {0.3 * $period}]
  if {[llength $ports_in] > 0} { set_input_delay $d -clock $clk $ports_in }
  if {[llength $ports_out] > 0} { set_output_delay $d -clock $clk $ports_out }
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
