// dnb_tech_ram_2p_2clk_chk: assertions for dnb_tech_ram_2p_2clk, bound from dnb_tech_bind.
//
// Checks: a write (we_i, on wr_clk_i) and a read (re_i, on rd_clk_i) use addresses below DEPTH;
//   the port enables are never unknown (in simulators with four-state values). Each check runs
//   on its own port's clock.
// Latency and handshakes: none; input-only module.
module dnb_tech_ram_2p_2clk_chk #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Write port of the checked RAM
    input logic                wr_clk_i,
    input logic                we_i,
    input logic [AddrBits-1:0] waddr_i,
    // Read port of the checked RAM
    input logic                rd_clk_i,
    input logic                re_i,
    input logic [AddrBits-1:0] raddr_i
);

  a_waddr_in_range :
  assert property (@(posedge wr_clk_i) we_i |-> (32'(waddr_i) < DEPTH))
  else $error("dnb_tech_ram_2p_2clk: write at address %0d, DEPTH is %0d", waddr_i, DEPTH);

  a_raddr_in_range :
  assert property (@(posedge rd_clk_i) re_i |-> (32'(raddr_i) < DEPTH))
  else $error("dnb_tech_ram_2p_2clk: read at address %0d, DEPTH is %0d", raddr_i, DEPTH);

  a_we_known :
  assert property (@(posedge wr_clk_i) !$isunknown(we_i))
  else $error("dnb_tech_ram_2p_2clk: we_i unknown");

  a_re_known :
  assert property (@(posedge rd_clk_i) !$isunknown(re_i))
  else $error("dnb_tech_ram_2p_2clk: re_i unknown");

endmodule
