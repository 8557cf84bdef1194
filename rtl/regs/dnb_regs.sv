// dnb_regs: registers, interrupts and error log. The APB4 completer (APB clock) crosses each
// access to the register file (link clock); the remote agent serves the partner's sideband
// register accesses on the file's second port and performs the local remote accesses; the
// interrupt level crosses back to the APB clock through dnb_tech_sync (irq_o, one link cycle and
// 2 to 3 APB cycles after the event).
module dnb_regs #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // APB clock domain.
    input  logic                pclk_i,
    input  logic                prst_ni,
           dnb_apb_if.completer apb,
    output logic                irq_o,
    // Link clock domain.
    input  logic                lclk_i,
    input  logic                lrst_ni,
           dnb_csr_if.regs      csr,
           dnb_sb_msg_if.src    sb_tx,
           dnb_sb_msg_if.dst    sb_rx,
    input  logic                link_up_i
);
  import dnb_regs_pkg::*;

  logic                            a_valid;
  reg_req_t                        a_req;
  logic                            a_ready;
  logic                            a_rsp_valid;
  reg_rsp_t                        a_rsp;
  logic                            b_valid;
  logic                            b_ready;
  reg_req_t                        b_req;
  logic                            b_rsp_valid;
  reg_rsp_t                        b_rsp;
  logic                            rr_start;
  logic                            rr_write;
  logic     [                15:0] rr_addr;
  logic     [                31:0] rr_wdata;
  logic                            rr_busy;
  logic                            rr_done;
  logic                            rr_err;
  logic     [                31:0] rr_rdata;
  logic     [dnb_pkg::NUM_ERR-1:0] rr_evt;
  logic                            irq_l;

  dnb_regs_apb u_apb (
      .pclk_i       (pclk_i),
      .prst_ni      (prst_ni),
      .apb          (apb),
      .lclk_i       (lclk_i),
      .lrst_ni      (lrst_ni),
      .l_valid_o    (a_valid),
      .l_req_o      (a_req),
      .l_rsp_valid_i(a_rsp_valid),
      .l_rsp_i      (a_rsp)
  );

  dnb_regs_file #(
      .CFG(CFG)
  ) u_file (
      .clk_i        (lclk_i),
      .rst_ni       (lrst_ni),
      .a_valid_i    (a_valid),
      .a_ready_o    (a_ready),
      .a_req_i      (a_req),
      .a_rsp_valid_o(a_rsp_valid),
      .a_rsp_o      (a_rsp),
      .b_valid_i    (b_valid),
      .b_ready_o    (b_ready),
      .b_req_i      (b_req),
      .b_rsp_valid_o(b_rsp_valid),
      .b_rsp_o      (b_rsp),
      .rr_start_o   (rr_start),
      .rr_write_o   (rr_write),
      .rr_addr_o    (rr_addr),
      .rr_wdata_o   (rr_wdata),
      .rr_busy_i    (rr_busy),
      .rr_done_i    (rr_done),
      .rr_err_i     (rr_err),
      .rr_rdata_i   (rr_rdata),
      .rr_evt_i     (rr_evt),
      .csr          (csr),
      .link_up_i    (link_up_i),
      .irq_o        (irq_l)
  );

  dnb_regs_remote u_remote (
      .clk_i        (lclk_i),
      .rst_ni       (lrst_ni),
      .sb_tx        (sb_tx),
      .sb_rx        (sb_rx),
      .rr_start_i   (rr_start),
      .rr_write_i   (rr_write),
      .rr_addr_i    (rr_addr),
      .rr_wdata_i   (rr_wdata),
      .sb_timeout_i (csr.ctrl.sb_timeout),
      .rr_busy_o    (rr_busy),
      .rr_done_o    (rr_done),
      .rr_err_o     (rr_err),
      .rr_rdata_o   (rr_rdata),
      .err_o        (rr_evt),
      .b_valid_o    (b_valid),
      .b_ready_i    (b_ready),
      .b_req_o      (b_req),
      .b_rsp_valid_i(b_rsp_valid),
      .b_rsp_i      (b_rsp)
  );

  dnb_tech_sync #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_irq_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (irq_l),
      .q_o   (irq_o)
  );

  // Port A is always ready; the handshake crossing never offers a second access before the
  // first one's response, so a_ready is not needed by the crossing.
  logic unused_a_ready;
  assign unused_a_ready = a_ready;

endmodule
