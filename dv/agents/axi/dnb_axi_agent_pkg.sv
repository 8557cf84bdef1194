// dnb_axi_agent_pkg: class-based AXI4 and AXI4-Stream agents (plain classes, no UVM).
// Transactions: dnb_axi_txn (a burst), dnb_axis_beat. Generators: dnb_axi_seq, dnb_axis_seq.
// Configuration: dnb_axi_knobs, dnb_axi_err_map (error windows of a subordinate).
// AXI4: dnb_axi_mgr_driver (manager), dnb_axi_sub_driver (subordinate with dnb_axi_mem),
// dnb_axi_monitor. AXI4-Stream: dnb_axis_src_driver, dnb_axis_sink_driver, dnb_axis_monitor.
// Drivers and monitors take a virtual dnb_axi_vif / dnb_axis_vif; each has cycle() (one rising
// edge: sample, then drive with nonblocking assignments) and run() (cycle() forever).
// Protocol checkers are the modules dnb_axi_chk and dnb_axis_chk.
package dnb_axi_agent_pkg;

  localparam int unsigned MAX_ID_BITS = 8;
  localparam int unsigned MAX_ADDR_BITS = 48;
  localparam int unsigned MAX_DATA_BITS = 1024;
  localparam int unsigned MAX_STRB_BITS = MAX_DATA_BITS / 8;

  localparam bit [1:0] BURST_FIXED = 2'b00;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [1:0] BURST_WRAP = 2'b10;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  `include "dnb_axi_txn.svh"
  `include "dnb_axi_knobs.svh"
  `include "dnb_axi_seq.svh"
  `include "dnb_axi_mem.svh"
  `include "dnb_axi_err_map.svh"
  `include "dnb_axi_mgr_driver.svh"
  `include "dnb_axi_sub_driver.svh"
  `include "dnb_axi_monitor.svh"
  `include "dnb_axis_beat.svh"
  `include "dnb_axis_seq.svh"
  `include "dnb_axis_src_driver.svh"
  `include "dnb_axis_sink_driver.svh"
  `include "dnb_axis_monitor.svh"

endpackage
