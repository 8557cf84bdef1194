// dnb_tech_ram_1p_chk: assertions for dnb_tech_ram_1p, bound from dnb_tech_bind.
//
// Checks: an access (req_i) uses an address below DEPTH; the access controls are never
//   unknown (in simulators with four-state values).
// Latency and handshakes: none; input-only module.
module dnb_tech_ram_1p_chk #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Signals of the checked RAM
    input logic                clk_i,
    input logic                req_i,
    input logic                we_i,
    input logic [AddrBits-1:0] addr_i
);

  a_addr_in_range :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < DEPTH))
  else $error("dnb_tech_ram_1p: access at address %0d, DEPTH is %0d", addr_i, DEPTH);

  a_controls_known :
  assert property (@(posedge clk_i) !$isunknown(req_i) && (!req_i || !$isunknown(we_i)))
  else $error("dnb_tech_ram_1p: req_i or we_i unknown");

endmodule
