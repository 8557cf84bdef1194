// dnb_regs_apb: APB4 completer in the APB clock domain; carries each access to the link clock
// register file and its response back through one dnb_req_rsp_sync.
// Latency: PREADY rises in the access phase once the response has crossed back (3 to 4 APB
// plus 4 to 5 link cycles after the setup phase). Writes need PSTRB all ones; a partial write
// is refused with PSLVERR and changes nothing. One access in flight, as APB allows.
// Resets: an access in flight across a link-domain reset ends with PSLVERR (read data zero)
// and is performed at most once; an APB-domain reset leaves no answer of an earlier access
// behind for the next one (dnb_req_rsp_sync, registers section).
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
  logic     rsp_abort;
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
  assign apb.prdata  = (rsp_valid && !rsp_abort) ? rsp.rdata : 32'd0;
  assign apb.pslverr = (rsp_valid && (rsp.err || rsp_abort)) || strb_bad;

  // Crossing ----------------------------------------------------------------------------------
  logic [REQ_BITS-1:0] l_req_bits;
  logic [RSP_BITS-1:0] rsp_bits;

  // The register file takes an access in the cycle it is offered (port A is always ready)
  // and answers it one cycle later.
  dnb_req_rsp_sync #(
      .REQ_WIDTH(REQ_BITS),
      .RSP_WIDTH(RSP_BITS)
  ) u_sync (
      .src_clk_i      (pclk_i),
      .src_rst_ni     (prst_ni),
      .src_valid_i    (req_valid),
      .src_ready_o    (req_ready),
      .src_req_i      (req),
      .src_rsp_valid_o(rsp_valid),
      .src_rsp_ready_i(rsp_ready),
      .src_rsp_o      (rsp_bits),
      .src_rsp_abort_o(rsp_abort),
      .dst_clk_i      (lclk_i),
      .dst_rst_ni     (lrst_ni),
      .dst_valid_o    (l_valid_o),
      .dst_ready_i    (1'b1),
      .dst_req_o      (l_req_bits),
      .dst_rsp_valid_i(l_rsp_valid_i),
      .dst_rsp_i      (l_rsp_i)
  );

  assign l_req_o = reg_req_t'(l_req_bits);
  assign rsp     = reg_rsp_t'(rsp_bits);

endmodule
