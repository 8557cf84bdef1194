// dnb_phy_syn_top: synthesis top of the logical PHY (dnb_phy),
// for its layout alone (make pnr PNR_UNITS=phy).
// Kept with the unit: a change of its ports or interfaces is made here too. Flat ports,
// one per signal of each interface port's modport, named <port>_<signal>; no logic besides
// the unit: latency and handshakes are the unit's.
module dnb_phy_syn_top #(
    parameter string CONFIG = "RFCTL",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned RDI_RDI_BITS = 8 * dnb_cfg_pkg::rdi_bytes(CFG),
    localparam int unsigned FE_M = CFG.NUM_MODULES,
    localparam int unsigned FE_PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned FE_W = CFG.LANE_WORD_BITS,
    localparam int unsigned PC_M = CFG.NUM_MODULES,
    localparam int unsigned PC_PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned CSR_NE = dnb_pkg::NUM_ERR
) (
    input logic clk_i,
    input logic rst_ni,
    // rdi: dnb_rdi_if.phy_data
    input logic rdi_tx_valid,
    input logic [RDI_RDI_BITS-1:0] rdi_tx_data,
    output logic rdi_tx_ready,
    output logic rdi_tx_slot,
    output logic rdi_rx_valid,
    output logic [RDI_RDI_BITS-1:0] rdi_rx_data,
    // fe: dnb_fe_if.phy
    output logic fe_tx_word_valid,
    output logic [FE_M-1:0][FE_PL-1:0][FE_W-1:0] fe_tx_lane,
    output logic [FE_M-1:0][FE_W-1:0] fe_tx_vld_lane,
    output logic [FE_M-1:0][FE_W-1:0] fe_tx_trk_lane,
    output logic [FE_M-1:0] fe_tx_en,
    input logic [FE_M-1:0] fe_rx_word_valid,
    input logic [FE_M-1:0][FE_PL-1:0][FE_W-1:0] fe_rx_lane,
    input logic [FE_M-1:0][FE_W-1:0] fe_rx_vld_lane,
    input logic [FE_M-1:0][FE_W-1:0] fe_rx_trk_lane,
    input logic [FE_M-1:0] fe_rx_clk_lock,
    input logic fe_pll_lock,
    // pc: dnb_phy_ctrl_if.phy
    input dnb_pkg::phy_tx_mode_e pc_tx_mode,
    input dnb_pkg::phy_pat_e pc_tx_pat,
    input dnb_pkg::phy_pat_e pc_rx_pat,
    input logic pc_cmp_start,
    input logic pc_deskew_start,
    input logic [PC_M-1:0] pc_reverse,
    input logic [PC_M-1:0][PC_PL-1:0] pc_fail_mask,
    input logic [PC_M-1:0][PC_PL-1:0] pc_tx_fail_mask,
    input logic pc_half_width,
    input logic [PC_M-1:0] pc_half_upper,
    input logic [PC_M-1:0] pc_tx_vld_spare,
    input logic [PC_M-1:0] pc_rx_vld_spare,
    input logic [1:0] pc_rate,
    input logic pc_lfsr_reset,
    input logic [1:0] pc_narrow,
    input logic [1:0] pc_link_modules,
    input logic pc_pll_lock,
    input logic [PC_M-1:0] pc_clk_lock,
    input logic pc_pm_entry,
    output logic [15:0] pc_cmp_words,
    output logic [PC_M-1:0][PC_PL-1:0] pc_cmp_err_mask,
    output logic [PC_M-1:0] pc_vld_ok,
    output logic [PC_M-1:0] pc_rev_detect,
    output logic [PC_M-1:0][PC_PL-1:0] pc_rev_err_mask,
    output logic pc_deskew_done,
    output logic pc_deskew_fail,
    // csr: dnb_csr_if.phy
    input dnb_pkg::dnb_ctrl_t csr_ctrl,
    output logic [15:0] csr_phy_lane_err,
    output logic [CSR_NE-1:0] csr_phy_err
);

  dnb_rdi_if #(.CFG(CFG)) rdi ();
  dnb_fe_if #(.CFG(CFG)) fe ();
  dnb_phy_ctrl_if #(.CFG(CFG)) pc ();
  dnb_csr_if #(.CFG(CFG)) csr ();

  assign rdi.tx_valid = rdi_tx_valid;
  assign rdi.tx_data = rdi_tx_data;
  assign rdi_tx_ready = rdi.tx_ready;
  assign rdi_tx_slot = rdi.tx_slot;
  assign rdi_rx_valid = rdi.rx_valid;
  assign rdi_rx_data = rdi.rx_data;
  assign fe_tx_word_valid = fe.tx_word_valid;
  assign fe_tx_lane = fe.tx_lane;
  assign fe_tx_vld_lane = fe.tx_vld_lane;
  assign fe_tx_trk_lane = fe.tx_trk_lane;
  assign fe_tx_en = fe.tx_en;
  assign fe.rx_word_valid = fe_rx_word_valid;
  assign fe.rx_lane = fe_rx_lane;
  assign fe.rx_vld_lane = fe_rx_vld_lane;
  assign fe.rx_trk_lane = fe_rx_trk_lane;
  assign fe.rx_clk_lock = fe_rx_clk_lock;
  assign fe.pll_lock = fe_pll_lock;
  assign pc.tx_mode = pc_tx_mode;
  assign pc.tx_pat = pc_tx_pat;
  assign pc.rx_pat = pc_rx_pat;
  assign pc.cmp_start = pc_cmp_start;
  assign pc.deskew_start = pc_deskew_start;
  assign pc.reverse = pc_reverse;
  assign pc.fail_mask = pc_fail_mask;
  assign pc.tx_fail_mask = pc_tx_fail_mask;
  assign pc.half_width = pc_half_width;
  assign pc.half_upper = pc_half_upper;
  assign pc.tx_vld_spare = pc_tx_vld_spare;
  assign pc.rx_vld_spare = pc_rx_vld_spare;
  assign pc.rate = pc_rate;
  assign pc.lfsr_reset = pc_lfsr_reset;
  assign pc.narrow = pc_narrow;
  assign pc.link_modules = pc_link_modules;
  assign pc.pll_lock = pc_pll_lock;
  assign pc.clk_lock = pc_clk_lock;
  assign pc.pm_entry = pc_pm_entry;
  assign pc_cmp_words = pc.cmp_words;
  assign pc_cmp_err_mask = pc.cmp_err_mask;
  assign pc_vld_ok = pc.vld_ok;
  assign pc_rev_detect = pc.rev_detect;
  assign pc_rev_err_mask = pc.rev_err_mask;
  assign pc_deskew_done = pc.deskew_done;
  assign pc_deskew_fail = pc.deskew_fail;
  assign csr.ctrl = csr_ctrl;
  assign csr_phy_lane_err = csr.phy_lane_err;
  assign csr_phy_err = csr.phy_err;

  dnb_phy #(
      .CFG(CFG)
  ) u_phy (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rdi(rdi),
      .fe(fe),
      .pc(pc),
      .csr(csr)
  );

endmodule
