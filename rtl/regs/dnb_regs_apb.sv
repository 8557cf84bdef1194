// dnb_regs_apb: APB4 completer in the APB clock domain; carries each access to the link clock
// register file through dnb_handshake_sync and its response back through a second one.
// Latency: PREADY rises in the access phase once the response has crossed back (about 2 APB
// plus 3 link cycles at 100/500 MHz). Writes need PSTRB all ones; a partial write is refused
// with PSLVERR and changes nothing. One access in flight, as APB allows.
module dnb_regs_apb (
    // APB side.
    input  logic                   pclk_i,
    input  logic                   prst_ni,
           dnb_apb_if.completer    apb,
    // Link clock side, to the register file's port A.
    input  logic                   lclk_i,
    input  logic                   lrst_ni,
    output logic                   l_valid_o,
    output dnb_regs_pkg::reg_req_t l_req_o,
    input  logic                   l_rsp_valid_i,
    input  dnb_regs_pkg::reg_rsp_t l_rsp_i
);
  import dnb_regs_pkg::*;

  localparam int unsigned REQ_BITS = $bits(reg_req_t);
  localparam int unsigned RSP_BITS = $bits(reg_rsp_t);

  // APB clock side ---------------------------------------------------------------------------
  logic     pending_q;
  logic     req_valid;
  logic     req_ready;
  reg_req_t req;
  logic     rsp_valid;
  logic     rsp_ready;
  reg_rsp_t rsp;
  logic     strb_bad;

  assign strb_bad = apb.pwrite && (apb.pstrb != 4'hF);
  // PPROT is accepted and ignored: every register is open to every access type (registers
  // section), so protection is the interconnect's decision.
  logic pprot_unused;
  assign pprot_unused = ^apb.pprot;
  assign req = '{addr: apb.paddr, write: apb.pwrite, wdata: apb.pwdata};
  // A new access starts in its setup phase (or the first access cycle) when none is pending.
  assign req_valid = apb.psel && !pending_q && !strb_bad;

  always_ff @(posedge pclk_i) begin
    if (!prst_ni) begin
      pending_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      pending_q <= 1'b1;
    end else if (rsp_valid && rsp_ready) begin
      pending_q <= 1'b0;
    end
  end

  assign rsp_ready   = apb.psel && apb.penable && pending_q;
  assign apb.pready  = (rsp_valid && rsp_ready) || (apb.psel && apb.penable && strb_bad);
  assign apb.prdata  = rsp_valid ? rsp.rdata : 32'd0;
  assign apb.pslverr = (rsp_valid && rsp.err) || strb_bad;

  // Crossings ---------------------------------------------------------------------------------
  logic                    l_req_valid;
  logic     [REQ_BITS-1:0] l_req_bits;
  logic                    l_rsp_pending_q;
  reg_rsp_t                l_rsp_q;
  logic                    l_rsp_ready;
  logic     [RSP_BITS-1:0] rsp_bits;

  dnb_handshake_sync #(
      .WIDTH(REQ_BITS)
  ) u_req_sync (
      .src_clk_i  (pclk_i),
      .src_rst_ni (prst_ni),
      .src_valid_i(req_valid),
      .src_ready_o(req_ready),
      .src_data_i (req),
      .dst_clk_i  (lclk_i),
      .dst_rst_ni (lrst_ni),
      .dst_valid_o(l_req_valid),
      .dst_ready_i(1'b1),
      .dst_data_o (l_req_bits)
  );

  assign l_valid_o = l_req_valid;
  assign l_req_o   = reg_req_t'(l_req_bits);

  // The register file answers one cycle after the access; hold the answer until it crosses.
  always_ff @(posedge lclk_i) begin
    if (!lrst_ni) begin
      l_rsp_pending_q <= 1'b0;
    end else if (l_rsp_valid_i) begin
      l_rsp_pending_q <= 1'b1;
    end else if (l_rsp_ready) begin
      l_rsp_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge lclk_i) begin
    if (l_rsp_valid_i) begin
      l_rsp_q <= l_rsp_i;
    end
  end

  dnb_handshake_sync #(
      .WIDTH(RSP_BITS)
  ) u_rsp_sync (
      .src_clk_i  (lclk_i),
      .src_rst_ni (lrst_ni),
      .src_valid_i(l_rsp_pending_q),
      .src_ready_o(l_rsp_ready),
      .src_data_i (l_rsp_q),
      .dst_clk_i  (pclk_i),
      .dst_rst_ni (prst_ni),
      .dst_valid_o(rsp_valid),
      .dst_ready_i(rsp_ready),
      .dst_data_o (rsp_bits)
  );

  assign rsp = reg_rsp_t'(rsp_bits);

endmodule
