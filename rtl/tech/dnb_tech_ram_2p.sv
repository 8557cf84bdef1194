// dnb_tech_ram_2p: two-port synchronous RAM (one write port, one read port, one clock),
// technology wrapper.
//
// Function: WIDTH x DEPTH words; one write (we_i) and one read (re_i) per cycle, at any two
//   addresses. No reset; contents and rdata_o are undefined until written or read.
// Latency: read data on rdata_o one cycle after re_i; rdata_o holds until the next read (on
//   macros without the hold, with READ_HOLD, as dnb_tech_ram_2p_2clk). A
//   read and a write of the same address in the same cycle return the old word.
// Handshakes: none; the caller keeps both addresses below DEPTH (asserted in the checker).
// Implementation: dnb_tech_ram_2p_2clk with both ports on clk_i (a flop array in simulation;
//   in synthesis the ASAP7 register-file macros or flops, by the rule of dnb_tech_pkg).
module dnb_tech_ram_2p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    // Hold register on the read data, for macros whose read data is not held (default off).
    parameter bit READ_HOLD = dnb_tech_pkg::RAM_READ_HOLD,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Clock
    input  logic                clk_i,
    // Write port
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   WIDTH-1:0] wdata_i,
    // Read port
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   WIDTH-1:0] rdata_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_tech_ram_2p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_chk_depth
    $error("dnb_tech_ram_2p: DEPTH must be at least 2");
  end

  dnb_tech_ram_2p_2clk #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .READ_HOLD(READ_HOLD)
  ) u_ram (
      .wr_clk_i(clk_i),
      .we_i    (we_i),
      .waddr_i (waddr_i),
      .wdata_i (wdata_i),
      .rd_clk_i(clk_i),
      .re_i    (re_i),
      .raddr_i (raddr_i),
      .rdata_o (rdata_o)
  );

endmodule
