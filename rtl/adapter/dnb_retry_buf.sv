// dnb_retry_buf: the retry buffer, RETRY_DEPTH flits of FLIT_MAX_BYTES in one one-port RAM.
//
// Function: entry i holds the DATA flit whose sequence number is i modulo RETRY_DEPTH. One
//   access per cycle: a write (wr_en_i) or a read (rd_en_i); the retry transmitter never
//   requests both in one cycle (it writes only new flits and reads only during a replay, when
//   no new flit is taken; asserted in its checker).
// Latency: read data on rd_flit_o one cycle after rd_en_i; it then holds until the next read.
//   After a write rd_flit_o is undefined (the RAM macros have no write-through).
// Handshakes: none. No reset: the RAM holds no control state.
module dnb_retry_buf #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG      = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           Depth    = CFG.RETRY_DEPTH,
    localparam int unsigned           IdxBits  = $clog2(Depth),
    localparam int unsigned           FlitBits = 8 * dnb_cfg_pkg::flit_max_bytes(CFG)
) (
    // Clock
    input  logic                clk_i,
    // Write port: a new DATA flit at its entry
    input  logic                wr_en_i,
    input  logic [ IdxBits-1:0] wr_idx_i,
    input  logic [FlitBits-1:0] wr_flit_i,
    // Read port: a flit to replay
    input  logic                rd_en_i,
    input  logic [ IdxBits-1:0] rd_idx_i,
    output logic [FlitBits-1:0] rd_flit_o
);

  if (!dnb_cfg_pkg::is_pow2(Depth) || Depth < 2) begin : g_chk_depth
    $error("dnb_retry_buf: RETRY_DEPTH must be a power of two of at least 2");
  end

  logic [IdxBits-1:0] addr;

  // Writes and reads never coincide, so the write address wins without a conflict.
  assign addr = wr_en_i ? wr_idx_i : rd_idx_i;

  dnb_tech_ram_1p #(
      .WIDTH(FlitBits),
      .DEPTH(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (wr_en_i || rd_en_i),
      .we_i   (wr_en_i),
      .addr_i (addr),
      .wdata_i(wr_flit_i),
      .rdata_o(rd_flit_o)
  );

endmodule
