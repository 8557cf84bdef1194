// dnb_regs_syn_top: synthesis top of the register block (dnb_regs),
// for its layout alone (make pnr PNR_UNITS=regs).
// Kept with the unit: a change of its ports or interfaces is made here too. Flat ports,
// one per signal of each interface port's modport, named <port>_<signal>; no logic besides
// the unit: latency and handshakes are the unit's.
module dnb_regs_syn_top #(
    parameter string CONFIG = "RFCTL",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned APB_ADDR_BITS = 12,
    localparam int unsigned CSR_M = CFG.NUM_MODULES,
    localparam int unsigned CSR_PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned CSR_NE = dnb_pkg::NUM_ERR,
    localparam int unsigned CSR_NC = dnb_pkg::NUM_CNT
) (
    input logic pclk_i,
    input logic prst_ni,
    // apb: dnb_apb_if.completer
    input logic [APB_ADDR_BITS-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic irq_o,
    input logic lclk_i,
    input logic lrst_ni,
    // csr: dnb_csr_if.regs
    output dnb_pkg::dnb_ctrl_t csr_ctrl,
    input dnb_pkg::ltsm_state_e csr_ltsm_state,
    input logic [1:0] csr_ltsm_rate,
    input logic csr_ltsm_half_width,
    input logic [CSR_M-1:0] csr_ltsm_reversed,
    input logic [CSR_M-1:0][CSR_PL-1:0] csr_ltsm_lane_fail,
    input logic [CSR_NE-1:0] csr_ltsm_err,
    input logic [CSR_NC-1:0] csr_ltsm_cnt,
    input dnb_pkg::lsm_state_e csr_lsm_state,
    input dnb_pkg::fmt_e csr_adp_fmt,
    input logic [7:0] csr_adp_retry_used,
    input logic [CSR_NE-1:0] csr_adp_err,
    input logic [CSR_NC-1:0] csr_adp_cnt,
    input logic [15:0] csr_phy_lane_err,
    input logic [CSR_NE-1:0] csr_phy_err,
    input logic [CSR_NE-1:0] csr_sb_err,
    input logic [CSR_NC-1:0] csr_sb_cnt,
    input logic [7:0] csr_prot_wr_outstanding,
    input logic [7:0] csr_prot_rd_outstanding,
    input logic [CSR_NE-1:0] csr_prot_err,
    // sb_tx: dnb_sb_msg_if.src
    output logic sb_tx_valid,
    output dnb_pkg::sb_msg_t sb_tx_msg,
    input logic sb_tx_ready,
    // sb_rx: dnb_sb_msg_if.dst
    input logic sb_rx_valid,
    input dnb_pkg::sb_msg_t sb_rx_msg,
    output logic sb_rx_ready,
    input logic link_up_i
);

  dnb_apb_if #(.ADDR_BITS(APB_ADDR_BITS)) apb ();
  dnb_csr_if #(.CFG(CFG)) csr ();
  dnb_sb_msg_if #() sb_tx ();
  dnb_sb_msg_if #() sb_rx ();

  assign apb.paddr = apb_paddr;
  assign apb.psel = apb_psel;
  assign apb.penable = apb_penable;
  assign apb.pwrite = apb_pwrite;
  assign apb.pwdata = apb_pwdata;
  assign apb.pstrb = apb_pstrb;
  assign apb.pprot = apb_pprot;
  assign apb_prdata = apb.prdata;
  assign apb_pready = apb.pready;
  assign apb_pslverr = apb.pslverr;
  assign csr_ctrl = csr.ctrl;
  assign csr.ltsm_state = csr_ltsm_state;
  assign csr.ltsm_rate = csr_ltsm_rate;
  assign csr.ltsm_half_width = csr_ltsm_half_width;
  assign csr.ltsm_reversed = csr_ltsm_reversed;
  assign csr.ltsm_lane_fail = csr_ltsm_lane_fail;
  assign csr.ltsm_err = csr_ltsm_err;
  assign csr.ltsm_cnt = csr_ltsm_cnt;
  assign csr.lsm_state = csr_lsm_state;
  assign csr.adp_fmt = csr_adp_fmt;
  assign csr.adp_retry_used = csr_adp_retry_used;
  assign csr.adp_err = csr_adp_err;
  assign csr.adp_cnt = csr_adp_cnt;
  assign csr.phy_lane_err = csr_phy_lane_err;
  assign csr.phy_err = csr_phy_err;
  assign csr.sb_err = csr_sb_err;
  assign csr.sb_cnt = csr_sb_cnt;
  assign csr.prot_wr_outstanding = csr_prot_wr_outstanding;
  assign csr.prot_rd_outstanding = csr_prot_rd_outstanding;
  assign csr.prot_err = csr_prot_err;
  assign sb_tx_valid = sb_tx.valid;
  assign sb_tx_msg = sb_tx.msg;
  assign sb_tx.ready = sb_tx_ready;
  assign sb_rx.valid = sb_rx_valid;
  assign sb_rx.msg = sb_rx_msg;
  assign sb_rx_ready = sb_rx.ready;

  dnb_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk_i(pclk_i),
      .prst_ni(prst_ni),
      .apb(apb),
      .irq_o(irq_o),
      .lclk_i(lclk_i),
      .lrst_ni(lrst_ni),
      .csr(csr),
      .sb_tx(sb_tx),
      .sb_rx(sb_rx),
      .link_up_i(link_up_i)
  );

endmodule
