// dnb_tech_ram_2p_chk: assertions for dnb_tech_ram_2p, bound from dnb_tech_bind.
//
// Checks: a write (we_i) and a read (re_i) use addresses below DEPTH; the port enables are
//   never unknown (in simulators with four-state values).
// Latency and handshakes: none; input-only module.
module dnb_tech_ram_2p_chk #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Signals of the checked RAM
    input logic                clk_i,
    input logic                we_i,
    input logic [AddrBits-1:0] waddr_i,
    input logic                re_i,
    input logic [AddrBits-1:0] raddr_i
);

  a_waddr_in_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < DEPTH))
  else $error("dnb_tech_ram_2p: write at address %0d, DEPTH is %0d", waddr_i, DEPTH);

  a_raddr_in_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < DEPTH))
  else $error("dnb_tech_ram_2p: read at address %0d, DEPTH is %0d", raddr_i, DEPTH);

  a_enables_known :
  assert property (@(posedge clk_i) !$isunknown(we_i) && !$isunknown(re_i))
  else $error("dnb_tech_ram_2p: we_i or re_i unknown");

endmodule
