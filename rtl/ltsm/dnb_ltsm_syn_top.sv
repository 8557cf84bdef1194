// dnb_ltsm_syn_top: synthesis top of the link training state machine (dnb_ltsm),
// for its layout alone (make pnr PNR_UNITS=ltsm).
// Kept with the unit: a change of its ports or interfaces is made here too. Flat ports,
// one per signal of each interface port's modport, named <port>_<signal>; no logic besides
// the unit: latency and handshakes are the unit's.
module dnb_ltsm_syn_top #(
    parameter string CONFIG = "RFCTL",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned PHY_M = CFG.NUM_MODULES,
    localparam int unsigned PHY_PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned FE_M = CFG.NUM_MODULES,
    localparam int unsigned CSR_M = CFG.NUM_MODULES,
    localparam int unsigned CSR_PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned CSR_NE = dnb_pkg::NUM_ERR,
    localparam int unsigned CSR_NC = dnb_pkg::NUM_CNT
) (
    input logic clk_i,
    input logic rst_ni,
    // phy: dnb_phy_ctrl_if.ltsm
    output dnb_pkg::phy_tx_mode_e phy_tx_mode,
    output dnb_pkg::phy_pat_e phy_tx_pat,
    output dnb_pkg::phy_pat_e phy_rx_pat,
    output logic phy_cmp_start,
    output logic phy_deskew_start,
    output logic [PHY_M-1:0] phy_reverse,
    output logic [PHY_M-1:0][PHY_PL-1:0] phy_fail_mask,
    output logic [PHY_M-1:0][PHY_PL-1:0] phy_tx_fail_mask,
    output logic phy_half_width,
    output logic [PHY_M-1:0] phy_half_upper,
    output logic [PHY_M-1:0] phy_tx_vld_spare,
    output logic [PHY_M-1:0] phy_rx_vld_spare,
    output logic [1:0] phy_rate,
    output logic phy_lfsr_reset,
    output logic [1:0] phy_narrow,
    output logic [1:0] phy_link_modules,
    output logic phy_pll_lock,
    output logic [PHY_M-1:0] phy_clk_lock,
    output logic phy_pm_entry,
    input logic [15:0] phy_cmp_words,
    input logic [PHY_M-1:0][PHY_PL-1:0] phy_cmp_err_mask,
    input logic [PHY_M-1:0] phy_vld_ok,
    input logic [PHY_M-1:0] phy_rev_detect,
    input logic [PHY_M-1:0][PHY_PL-1:0] phy_rev_err_mask,
    input logic phy_deskew_done,
    input logic phy_deskew_fail,
    // fe: dnb_fe_if.ltsm
    output logic [1:0] fe_rate,
    output logic [FE_M-1:0][3:0] fe_tx_eq,
    output logic [FE_M-1:0][3:0] fe_rx_eq,
    output logic [FE_M-1:0] fe_rx_clk_trk,
    input logic fe_pll_lock,
    input logic [FE_M-1:0] fe_rx_clk_lock,
    // rdi: dnb_rdi_if.ltsm
    input dnb_pkg::rdi_req_e rdi_state_req,
    output dnb_pkg::rdi_state_e rdi_state_sts,
    output logic [1:0] rdi_rate,
    output logic rdi_half_width,
    // sb_tx: dnb_sb_msg_if.src
    output logic sb_tx_valid,
    output dnb_pkg::sb_msg_t sb_tx_msg,
    input logic sb_tx_ready,
    // sb_rx: dnb_sb_msg_if.dst
    input logic sb_rx_valid,
    input dnb_pkg::sb_msg_t sb_rx_msg,
    output logic sb_rx_ready,
    // csr: dnb_csr_if.ltsm
    input dnb_pkg::dnb_ctrl_t csr_ctrl,
    output dnb_pkg::ltsm_state_e csr_ltsm_state,
    output logic [1:0] csr_ltsm_rate,
    output logic csr_ltsm_half_width,
    output logic [CSR_M-1:0] csr_ltsm_reversed,
    output logic [CSR_M-1:0][CSR_PL-1:0] csr_ltsm_lane_fail,
    output logic [CSR_NE-1:0] csr_ltsm_err,
    output logic [CSR_NC-1:0] csr_ltsm_cnt
);

  dnb_phy_ctrl_if #(.CFG(CFG)) phy ();
  dnb_fe_if #(.CFG(CFG)) fe ();
  dnb_rdi_if #(.CFG(CFG)) rdi ();
  dnb_sb_msg_if #() sb_tx ();
  dnb_sb_msg_if #() sb_rx ();
  dnb_csr_if #(.CFG(CFG)) csr ();

  assign phy_tx_mode = phy.tx_mode;
  assign phy_tx_pat = phy.tx_pat;
  assign phy_rx_pat = phy.rx_pat;
  assign phy_cmp_start = phy.cmp_start;
  assign phy_deskew_start = phy.deskew_start;
  assign phy_reverse = phy.reverse;
  assign phy_fail_mask = phy.fail_mask;
  assign phy_tx_fail_mask = phy.tx_fail_mask;
  assign phy_half_width = phy.half_width;
  assign phy_half_upper = phy.half_upper;
  assign phy_tx_vld_spare = phy.tx_vld_spare;
  assign phy_rx_vld_spare = phy.rx_vld_spare;
  assign phy_rate = phy.rate;
  assign phy_lfsr_reset = phy.lfsr_reset;
  assign phy_narrow = phy.narrow;
  assign phy_link_modules = phy.link_modules;
  assign phy_pll_lock = phy.pll_lock;
  assign phy_clk_lock = phy.clk_lock;
  assign phy_pm_entry = phy.pm_entry;
  assign phy.cmp_words = phy_cmp_words;
  assign phy.cmp_err_mask = phy_cmp_err_mask;
  assign phy.vld_ok = phy_vld_ok;
  assign phy.rev_detect = phy_rev_detect;
  assign phy.rev_err_mask = phy_rev_err_mask;
  assign phy.deskew_done = phy_deskew_done;
  assign phy.deskew_fail = phy_deskew_fail;
  assign fe_rate = fe.rate;
  assign fe_tx_eq = fe.tx_eq;
  assign fe_rx_eq = fe.rx_eq;
  assign fe_rx_clk_trk = fe.rx_clk_trk;
  assign fe.pll_lock = fe_pll_lock;
  assign fe.rx_clk_lock = fe_rx_clk_lock;
  assign rdi.state_req = rdi_state_req;
  assign rdi_state_sts = rdi.state_sts;
  assign rdi_rate = rdi.rate;
  assign rdi_half_width = rdi.half_width;
  assign sb_tx_valid = sb_tx.valid;
  assign sb_tx_msg = sb_tx.msg;
  assign sb_tx.ready = sb_tx_ready;
  assign sb_rx.valid = sb_rx_valid;
  assign sb_rx.msg = sb_rx_msg;
  assign sb_rx_ready = sb_rx.ready;
  assign csr.ctrl = csr_ctrl;
  assign csr_ltsm_state = csr.ltsm_state;
  assign csr_ltsm_rate = csr.ltsm_rate;
  assign csr_ltsm_half_width = csr.ltsm_half_width;
  assign csr_ltsm_reversed = csr.ltsm_reversed;
  assign csr_ltsm_lane_fail = csr.ltsm_lane_fail;
  assign csr_ltsm_err = csr.ltsm_err;
  assign csr_ltsm_cnt = csr.ltsm_cnt;

  dnb_ltsm #(
      .CFG(CFG)
  ) u_ltsm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phy(phy),
      .fe(fe),
      .rdi(rdi),
      .sb_tx(sb_tx),
      .sb_rx(sb_rx),
      .csr(csr)
  );

endmodule
