// dnb_axi_vif: verification-side AXI4 port (no USER signals) with its clock and reset, for the
// class-based agents of dv/agents/axi. The signal names are those of rtl/if/dnb_axi_if.
// Hooking a port: a bench whose design port is a dnb_axi_if joins it with dnb_axi_vif_conn_mgr
// (the agent is the manager) or dnb_axi_vif_conn_sub (the agent is the subordinate); a bench
// whose design has flat ports (dnb_d2d_top) connects them to this interface's signals by name,
// e.g. .s_axi_awvalid(vif.aw_valid), .s_axi_awready(vif.aw_ready).
// Drivers write outputs just after the rising edge (nonblocking, after #0 of the edge) and
// sample inputs at the rising edge; there is no clocking block.
interface dnb_axi_vif #(
    parameter int unsigned ID_BITS   = 8,
    parameter int unsigned ADDR_BITS = 48,
    parameter int unsigned DATA_BITS = 1024
) (
    input logic clk_i,  // AXI clock
    input logic rst_ni  // AXI reset, active low, synchronous to clk_i
);
  localparam int unsigned STRB_BITS = DATA_BITS / 8;

  logic [  ID_BITS-1:0] aw_id;
  logic [ADDR_BITS-1:0] aw_addr;
  logic [          7:0] aw_len;
  logic [          2:0] aw_size;
  logic [          1:0] aw_burst;
  logic                 aw_lock;
  logic [          3:0] aw_cache;
  logic [          2:0] aw_prot;
  logic [          3:0] aw_qos;
  logic [          3:0] aw_region;
  logic                 aw_valid;
  logic                 aw_ready;
  logic [DATA_BITS-1:0] w_data;
  logic [STRB_BITS-1:0] w_strb;
  logic                 w_last;
  logic                 w_valid;
  logic                 w_ready;
  logic [  ID_BITS-1:0] b_id;
  logic [          1:0] b_resp;
  logic                 b_valid;
  logic                 b_ready;
  logic [  ID_BITS-1:0] ar_id;
  logic [ADDR_BITS-1:0] ar_addr;
  logic [          7:0] ar_len;
  logic [          2:0] ar_size;
  logic [          1:0] ar_burst;
  logic                 ar_lock;
  logic [          3:0] ar_cache;
  logic [          2:0] ar_prot;
  logic [          3:0] ar_qos;
  logic [          3:0] ar_region;
  logic                 ar_valid;
  logic                 ar_ready;
  logic [  ID_BITS-1:0] r_id;
  logic [DATA_BITS-1:0] r_data;
  logic [          1:0] r_resp;
  logic                 r_last;
  logic                 r_valid;
  logic                 r_ready;
endinterface
