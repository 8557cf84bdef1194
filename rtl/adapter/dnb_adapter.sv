// dnb_adapter: die-to-die adapter top, between the FDI and the RDI.
//
// Function: transmit path packer -> retry transmitter (sequence numbers, ack fields, CRC,
//   retry buffer, replay, CTRL insertion) -> TX gearbox -> RDI; receive path RDI -> RX gearbox
//   -> CRC check -> retry receiver, with the unpacker beside the CRC check, gated by the retry
//   receiver's decision -> FDI. The link state manager drives the RDI state requests, the
//   link-management sideband messages, link_up and the link resets of both paths. Raw format
//   passes the CRC and retry units unchanged.
// Latency (256-byte flits on 256-byte chunks): FDI item to RDI chunk 3 cycles (packer flit
//   register 1, retry transmitter stage 1 and its output register 2, TX gearbox bypass 0; where
//   a flit spans several RDI chunks the packer takes 2 cycles to its flit register and offers
//   the flit when it closes); RDI chunk to fdi.rx_slot 2 cycles (RX gearbox bypass 0,
//   unpacker stages 1 and 2 beside CRC check stage 1 and the retry receiver's decision).
// Handshakes: FDI transmit valid/ready, FDI receive without backpressure, RDI transmit
//   valid/ready, RDI receive without backpressure, sideband queues valid/ready.
// Reset: synchronous, active low. The receive path is also held in reset while link_up is low;
//   the transmit path until the partner's receive path runs as well (link state manager).
//   prot_reset_i (level, link clock: the die's protocol layer in reset) takes the link down on
//   both dies and holds it down until it ends (link state manager).
module dnb_adapter #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (link clock)
    input logic clk_i,
    input logic rst_ni,
    // Protocol layer reset (level, link clock; a unit test without bridges leaves it low)
    input logic prot_reset_i = 1'b0,
    // Flit-aware boundary to the protocol layer
    dnb_fdi_if.adapter fdi,
    // Raw boundary to the logical PHY
    dnb_rdi_if.adapter rdi,
    // Link-management sideband queues (class SBC_LINK)
    dnb_sb_msg_if.src sb_tx,
    dnb_sb_msg_if.dst sb_rx,
    // Control and status
    dnb_csr_if.adapter csr,
    // The partner's receive pool per class (slots), from the parameter exchange: the start
    // value of the protocol TX bridge's credit counters; registered, constant while link_up
    output logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] partner_pool_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned CntIdxBits = $clog2(NUM_CNT);
  // Floor of the retry engine's timers: the longest round trip of a flit and its answer (ack,
  // or the replay start for a nak) without ack coalescing, at the lowest rate and half width
  // of either configuration (at RF-control a 68-byte flit then spans 17 cycles, and a few
  // flits may wait ahead of the answer in each direction), with room for a channel of some
  // tens of cycles.
  localparam int unsigned AckRttCycles = 256;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  dnb_flit_if #(.CFG(CFG)) rtx_flit ();  // packer to the retry transmitter
  dnb_flit_if #(.CFG(CFG)) tx_flit ();  // retry transmitter to TX gearbox
  dnb_flit_if #(.CFG(CFG)) rx_flit ();  // RX gearbox to CRC check
  dnb_flit_if #(.CFG(CFG)) unp_flit ();  // the same flits to the unpacker
  dnb_flit_if #(.CFG(CFG)) chk_flit ();  // CRC check to retry receiver
  dnb_ack_if ack_if ();
  dnb_rxdec_if dec_if ();
  // Copies of the FDI and RDI inside the adapter: each unit takes the modport with only the
  // signals it drives (packer, unpacker; TX gearbox, RX gearbox, link state manager), which
  // the adapter's own modport ports cannot hand down.
  dnb_fdi_if #(.CFG(CFG)) fdi_int ();
  dnb_rdi_if #(.CFG(CFG)) rdi_int ();

  fmt_e                             fmt;
  logic                             link_up;
  logic                             link_reset;
  logic                             tx_reset;
  logic                             gb_flush;
  logic                             rdi_hold_q;
  logic                             tx_flush;
  logic                             rx_flush;
  logic                             tx_resync;
  logic                             stop;
  logic                             link_active;
  logic                             replay_all;
  logic                             retrain;
  logic                             packer_idle;
  logic                             retry_empty;
  logic [dnb_cfg_pkg::SEQ_BITS-1:0] retry_used;
  logic                             escalate;
  logic                             replay;
  logic                             flit_tx;
  logic                             crc_err;
  logic                             seq_err;
  logic                             flit_rx;
  logic [              NUM_ERR-1:0] lsm_err;

  // ---------------------------------------------------------------------------------------
  // Transmit path
  // ---------------------------------------------------------------------------------------
  dnb_flit_packer #(
      .CFG(CFG)
  ) u_packer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fdi              (fdi_int),
      .out              (rtx_flit),
      .arb_weight_i     (csr.ctrl.arb_weight),
      .partial_timeout_i(csr.ctrl.partial_flit_timeout),
      .credit_timeout_i (csr.ctrl.credit_timeout),
      .fmt_i            (fmt),
      .idle_fill_i      (csr.ctrl.idle_fill),
      .stop_i           (stop),
      .link_reset_i     (tx_reset),
      .idle_o           (packer_idle)
  );

  dnb_retry_tx #(
      .CFG           (CFG),
      .ACK_RTT_CYCLES(AckRttCycles)
  ) u_retry_tx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in              (rtx_flit),
      .out             (tx_flit),
      .ack             (ack_if),
      .cred_i          (fdi.cred_released),
      .fmt_i           (fmt),
      .replay_timeout_i(csr.ctrl.replay_timeout),
      .replay_max_i    (csr.ctrl.replay_max),
      .ack_timeout_i   (csr.ctrl.ack_timeout),
      .link_reset_i    (tx_reset),
      .link_active_i   (link_active),
      .replay_all_i    (replay_all),
      .partner_flit_i  (chk_flit.valid),
      .buf_empty_o     (retry_empty),
      .used_o          (retry_used),
      .escalate_o      (escalate),
      .replay_o        (replay),
      .flit_tx_o       (flit_tx)
  );

  dnb_tx_gearbox #(
      .CFG(CFG)
  ) u_tx_gearbox (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (tx_flush),
      .resync_i(tx_resync),
      .fmt_i   (fmt),
      .in      (tx_flit),
      .rdi     (rdi_int)
  );

  // ---------------------------------------------------------------------------------------
  // Receive path
  // ---------------------------------------------------------------------------------------
  dnb_rx_gearbox #(
      .CFG(CFG)
  ) u_rx_gearbox (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(rx_flush),
      .fmt_i  (fmt),
      .rdi    (rdi_int),
      .out    (rx_flit)
  );

  // The unpacker sees the same flit as the CRC check; its own interface carries its ready.
  assign unp_flit.valid  = rx_flit.valid;
  assign unp_flit.flit   = rx_flit.flit;
  assign unp_flit.fmt    = rx_flit.fmt;
  assign unp_flit.bad    = rx_flit.bad;
  assign unp_flit.replay = rx_flit.replay;

  dnb_crc_check #(
      .CFG(CFG)
  ) u_crc_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in    (rx_flit),
      .out   (chk_flit)
  );

  dnb_retry_rx #(
      .CFG           (CFG),
      .ACK_RTT_CYCLES(AckRttCycles)
  ) u_retry_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .chk             (chk_flit),
      .dec             (dec_if),
      .ack             (ack_if),
      .fmt_i           (fmt),
      .ack_threshold_i (csr.ctrl.ack_threshold),
      .ack_timeout_i   (csr.ctrl.ack_timeout),
      .replay_timeout_i(csr.ctrl.replay_timeout),
      .link_reset_i    (link_reset),
      .link_active_i   (link_active),
      .crc_err_o       (crc_err),
      .seq_err_o       (seq_err),
      .flit_rx_o       (flit_rx)
  );

  dnb_flit_unpacker #(
      .CFG(CFG)
  ) u_unpacker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset),
      .in          (unp_flit),
      .s1_flit_i   (chk_flit.flit),
      .dec         (dec_if),
      .fdi         (fdi_int),
      .ack         (ack_if)
  );

  // ---------------------------------------------------------------------------------------
  // Link state manager
  // ---------------------------------------------------------------------------------------
  dnb_lsm #(
      .CFG(CFG)
  ) u_lsm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rdi           (rdi_int),
      .sb_tx         (sb_tx),
      .sb_rx         (sb_rx),
      .fmt_mask_i    (csr.ctrl.fmt_mask),
      .retrain_req_i (csr.ctrl.retrain_req),
      .pm_req_i      (csr.ctrl.pm_req),
      .pm_exit_i     (csr.ctrl.pm_exit),
      .pm_deny_i     (csr.ctrl.pm_deny),
      .timeout_i     (csr.ctrl.train_timeout),
      .prot_reset_i  (prot_reset_i),
      .retry_empty_i (retry_empty),
      .escalate_i    (escalate),
      .tx_idle_i     (packer_idle),
      .state_o       (csr.lsm_state),
      .fmt_o         (fmt),
      .link_up_o     (link_up),
      .link_reset_o  (link_reset),
      .tx_reset_o    (tx_reset),
      .flush_o       (gb_flush),
      .stop_o        (stop),
      .replay_all_o  (replay_all),
      .retrain_o     (retrain),
      .partner_pool_o(partner_pool_o),
      .err_o         (lsm_err)
  );

  // The retry state is frozen outside ACTIVE (retrain, L1).
  assign link_active           = (csr.lsm_state == LS_ACTIVE);

  assign fdi.link_up           = link_up;

  // FDI and RDI ports to the internal copies.
  assign fdi_int.tx_valid      = fdi.tx_valid;
  assign fdi_int.tx_hdr        = fdi.tx_hdr;
  assign fdi_int.tx_data       = fdi.tx_data;
  assign fdi_int.tx_lead_count = fdi.tx_lead_count;
  assign fdi_int.tx_lead       = fdi.tx_lead;
  assign fdi_int.cred_released = fdi.cred_released;
  assign fdi.tx_ready          = fdi_int.tx_ready;
  // No slot is presented while link_up is low: the unpacker's pipeline may still hold a flit
  // decided in the last cycle before the link fell (a Raw retrain falls during traffic).
  assign fdi.rx_count          = link_up ? fdi_int.rx_count : '0;
  assign fdi.rx_hdr            = fdi_int.rx_hdr;
  assign fdi.rx_slot           = fdi_int.rx_slot;
  assign fdi.cred_partner      = fdi_int.cred_partner;
  assign rdi.tx_valid          = rdi_int.tx_valid;
  assign rdi.tx_data           = rdi_int.tx_data;
  assign rdi.state_req         = rdi_int.state_req;
  assign rdi_int.tx_ready      = rdi.tx_ready;
  assign rdi_int.tx_slot       = rdi.tx_slot;
  assign rdi_int.rx_valid      = rdi.rx_valid;
  assign rdi_int.rx_data       = rdi.rx_data;
  assign rdi_int.state_sts     = rdi.state_sts;
  assign rdi_int.rate          = rdi.rate;
  assign rdi_int.half_width    = rdi.half_width;

  // The gearboxes start empty in every ACTIVE period: a chunk cut short by a retrain or a
  // PM entry is never completed after it, so both sides restart at a chunk boundary.
  // RDI hold rule: a chunk offered to an ACTIVE PHY stays offered until it is taken, so a
  // flush that starts while one is pending waits for its handshake (or for the PHY to leave
  // ACTIVE, after which it takes no chunk). The pending state is registered, which keeps the
  // flush off the combinational path from the gearbox's own tx_valid.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdi_hold_q <= 1'b0;
    end else begin
      rdi_hold_q <= rdi_int.tx_valid && !rdi_int.tx_ready && (rdi_int.state_sts == RDI_ACTIVE);
    end
  end

  assign tx_flush  = (tx_reset || gb_flush) && !(rdi_hold_q && (rdi_int.state_sts == RDI_ACTIVE));
  assign rx_flush  = link_reset || gb_flush;
  // A flush while the link holds (retrain, L1; in Raw only an L1 exit keeps it) ends with a
  // replay start; the TX gearbox then discards everything up to the replay-start flit (in Raw
  // only CTRL and IDLE flits can be left in the retry transmitter after the PM drain).
  assign tx_resync = !tx_reset;

  // ---------------------------------------------------------------------------------------
  // Status, error events and counters
  // ---------------------------------------------------------------------------------------
  // A flit rejected by the retry receiver (destination not enabled, reserved slot type),
  // registered like the other event pulses.
  logic rx_reject_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_reject_q <= 1'b0;
    end else begin
      rx_reject_q <= dec_if.valid && dec_if.reject;
    end
  end

  assign csr.adp_fmt = fmt;
  assign csr.adp_retry_used = retry_used;

  always_comb begin
    csr.adp_err                 = lsm_err;
    csr.adp_err[ERR_CRC]        = crc_err;
    csr.adp_err[ERR_SEQ]        = seq_err;
    csr.adp_err[ERR_REPLAY_ESC] = escalate;
    csr.adp_err[ERR_PROTO]      = rx_reject_q;
  end

  always_comb begin
    csr.adp_cnt                              = '0;
    csr.adp_cnt[CntIdxBits'(CNT_FLIT_TX)]    = flit_tx;
    csr.adp_cnt[CntIdxBits'(CNT_FLIT_RX)]    = flit_rx;
    csr.adp_cnt[CntIdxBits'(CNT_CRC_ERR)]    = crc_err;
    csr.adp_cnt[CntIdxBits'(CNT_REPLAY)]     = replay;
    csr.adp_cnt[CntIdxBits'(CNT_RETRAIN)]    = retrain;
    csr.adp_cnt[CntIdxBits'(CNT_PROTO_DROP)] = rx_reject_q;
    csr.adp_cnt[CntIdxBits'(CNT_SEQ_ERR)]    = seq_err;
  end

endmodule
