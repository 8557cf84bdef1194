// dnb_axis_vif: verification-side AXI4-Stream port with its clock and reset, for the
// class-based agents of dv/agents/axi. The signal names are those of rtl/if/dnb_axis_if.
// Hooking a port: dnb_axis_vif_conn_src (the agent is the source) or dnb_axis_vif_conn_dst (the
// agent is the sink) join it to a design's dnb_axis_if; flat ports connect by name, e.g.
// .s_axis_tvalid(vif.t_valid).
interface dnb_axis_vif #(
    parameter int unsigned DATA_BITS = 1024,
    parameter int unsigned DEST_BITS = 8,
    parameter int unsigned USER_BITS = 8
) (
    input logic clk_i,  // AXI clock
    input logic rst_ni  // AXI reset, active low, synchronous to clk_i
);
  logic [  DATA_BITS-1:0] t_data;
  logic [DATA_BITS/8-1:0] t_keep;
  logic                   t_last;
  logic [  DEST_BITS-1:0] t_dest;
  logic [  USER_BITS-1:0] t_user;
  logic                   t_valid;
  logic                   t_ready;
endinterface
