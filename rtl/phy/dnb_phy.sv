// dnb_phy: top of the logical PHY (logical PHY section): transmit (dnb_phy_tx) and receive
// (dnb_phy_rx) between the RDI and the front end, controlled by the LTSM.
//
// Interfaces: rdi carries the chunk data only (modport phy_data); the RDI state signals
//   (state_req, state_sts, rate, half_width) belong to the LTSM, which connects the same
//   dnb_rdi_if instance through modport ltsm. pc is the LTSM's control and the training
//   results; fe the front end's mainband (rx_clk_lock and the rate and PLL signals are the
//   LTSM's); csr gives pattern_err_max, pattern_words and lane_sel and takes the lane error
//   readout.
// Lane masks: the transmitter's map takes tx_fail_mask (the lanes the partner's receiver
//   reported), the receiver's unmap and deskew take fail_mask (the lanes this receiver found),
//   so both ends of each direction skip the same lanes.
// Data mode of the receiver: pc.tx_mode = TXM_DATA (the LTSM switches both directions to data
//   mode together on entry to LINKINIT).
// Latency: transmit one cycle (RDI chunk to front-end words), receive two cycles (front-end
//   word to RDI chunk at zero skew), with and without lane repair.
// Link health: in data mode a deskew overflow, a forwarded-clock or PLL lock loss (pc.clk_lock,
//   pc.pll_lock; a clock lost while pc.pm_entry is seen when it falls) or a run of valid framing
//   errors raises ERR_PHY_LINK on csr.phy_err and takes the deskew out of alignment.
// Reset: synchronous, rst_ni sampled on clk_i.
module dnb_phy #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (link clock)
    input logic               clk_i,
    input logic               rst_ni,
    // Raw die-to-die boundary, data signals
          dnb_rdi_if.phy_data rdi,
    // Front end mainband lanes
          dnb_fe_if.phy       fe,
    // LTSM control and training results
          dnb_phy_ctrl_if.phy pc,
    // Registers
          dnb_csr_if.phy      csr
);
  import dnb_pkg::*;

  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned ErrPhyLink = int'(ERR_PHY_LINK);

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  dnb_phy_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_valid_i        (rdi.tx_valid),
      .tx_ready_o        (rdi.tx_ready),
      .tx_slot_o         (rdi.tx_slot),
      .tx_data_i         (rdi.tx_data),
      .tx_mode_i         (pc.tx_mode),
      .tx_pat_i          (pc.tx_pat),
      .reverse_i         (pc.reverse),
      .fail_mask_i       (pc.tx_fail_mask),
      .half_width_i      (pc.half_width),
      .half_upper_i      (pc.half_upper),
      .vld_spare_i       (pc.tx_vld_spare),
      .rate_i            (pc.rate),
      .link_modules_i    (pc.link_modules),
      .lfsr_reset_i      (pc.lfsr_reset),
      .fe_tx_word_valid_o(fe.tx_word_valid),
      .fe_tx_lane_o      (fe.tx_lane),
      .fe_tx_vld_lane_o  (fe.tx_vld_lane),
      .fe_tx_trk_lane_o  (fe.tx_trk_lane),
      .fe_tx_en_o        (fe.tx_en)
  );

  // Lock status: the LTSM's synchronized copies (one synchronizer per signal in the block).
  logic lock_ok;
  logic clk_ok;
  logic clk_lost_q;
  logic health_evt;

  // Only the modules the link uses have a partner, so only their forwarded clocks count.
  logic [M-1:0] mod_act;
  for (genvar m = 0; m < M; m++) begin : g_act
    assign mod_act[m] = (m <= int'(pc.link_modules));
  end
  assign clk_ok = &(pc.clk_lock | ~mod_act);

  // PM entry: from the partner's L1 or L2 request until this die's exchange ends, the partner
  // may end its own exchange and turn its transmitter off at any time, which stops its
  // forwarded clocks. A clock loss there is held and shown to the monitor only in the cycle
  // after pc.pm_entry falls, together with the mainband mode that follows: off after an entry
  // (no event), data mode after a refused one (a real loss, reported).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clk_lost_q <= 1'b0;
    end else begin
      clk_lost_q <= pc.pm_entry && (clk_lost_q || !clk_ok);
    end
  end

  assign lock_ok = pc.pll_lock && (pc.pm_entry || (clk_ok && !clk_lost_q));

  dnb_phy_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fe_rx_word_valid_i(fe.rx_word_valid),
      .fe_rx_lane_i      (fe.rx_lane),
      .fe_rx_vld_lane_i  (fe.rx_vld_lane),
      .rx_valid_o        (rdi.rx_valid),
      .rx_data_o         (rdi.rx_data),
      .data_mode_i       (pc.tx_mode == TXM_DATA),
      .mb_off_i          (pc.tx_mode == TXM_OFF),
      .rx_pat_i          (pc.rx_pat),
      .cmp_start_i       (pc.cmp_start),
      .deskew_start_i    (pc.deskew_start),
      .fail_mask_i       (pc.fail_mask),
      .half_width_i      (pc.half_width),
      .half_upper_i      (pc.half_upper),
      .vld_spare_i       (pc.rx_vld_spare),
      .lfsr_reset_i      (pc.lfsr_reset),
      .narrow_i          (pc.narrow),
      .link_modules_i    (pc.link_modules),
      .err_max_i         (csr.ctrl.pattern_err_max),
      .lane_sel_i        (csr.ctrl.lane_sel),
      .pattern_words_i   (csr.ctrl.pattern_words),
      .cmp_words_o       (pc.cmp_words),
      .cmp_err_mask_o    (pc.cmp_err_mask),
      .vld_ok_o          (pc.vld_ok),
      .rev_detect_o      (pc.rev_detect),
      .rev_err_mask_o    (pc.rev_err_mask),
      .deskew_done_o     (pc.deskew_done),
      .deskew_fail_o     (pc.deskew_fail),
      .lock_ok_i         (lock_ok),
      .lane_err_o        (csr.phy_lane_err),
      .health_evt_o      (health_evt)
  );

  // The PHY logs only the link health event; training failures are the LTSM's to log.
  always_comb begin
    csr.phy_err             = '0;
    csr.phy_err[ErrPhyLink] = health_evt;
  end

endmodule
