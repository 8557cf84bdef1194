// One die of the PHY pair test bench: the logical PHY (dnb_phy), its training state machine
// (dnb_ltsm) and the sideband controller (dnb_sb_ctrl), connected through the block's
// interfaces, with the front-end signals as flat ports named as the top level's fe_* ports.
// The register file is replaced by ctrl_i (the dnb_ctrl_t fields the test drives, registers
// section of the specification); the adapter side of the RDI (interface instance rdi) is driven
// by the test. The link management and register access sideband classes are idle: nothing is
// sent on them, and a received message is counted in link_rx_count (none is expected).
// Latency and handshakes: those of the units; the wrapper adds no logic.
module tb_phy_die #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    // Derived widths (not to be overridden)
    localparam int unsigned M = CFG.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned W = CFG.LANE_WORD_BITS
) (
    // Link clock, sideband clock and their resets (synchronous, active low)
    input  logic                            lclk_i,
    input  logic                            lrst_ni,
    input  logic                            sbclk_i,
    input  logic                            sbrst_ni,
    // Control fields (the register file's outputs)
    input  dnb_pkg::dnb_ctrl_t              ctrl_i,
    // Front end, mainband
    output logic                            fe_tx_word_valid_o,
    output logic               [M*PL*W-1:0] fe_tx_lane_o,
    output logic               [   M*W-1:0] fe_tx_vld_o,
    output logic               [   M*W-1:0] fe_tx_trk_o,
    output logic               [     M-1:0] fe_tx_en_o,
    input  logic               [     M-1:0] fe_rx_word_valid_i,
    input  logic               [M*PL*W-1:0] fe_rx_lane_i,
    input  logic               [   M*W-1:0] fe_rx_vld_i,
    input  logic               [   M*W-1:0] fe_rx_trk_i,
    input  logic               [     M-1:0] fe_rx_clk_lock_i,
    output logic               [     M-1:0] fe_rx_clk_trk_o,
    // Front end, rate and equalization
    output logic               [       1:0] fe_rate_o,
    input  logic                            fe_pll_lock_i,
    output logic               [   M*4-1:0] fe_tx_eq_o,
    output logic               [   M*4-1:0] fe_rx_eq_o,
    // Front end, sideband (sbclk)
    output logic               [      31:0] fe_sb_tx_word_o,
    output logic                            fe_sb_tx_valid_o,
    input  logic               [      31:0] fe_sb_rx_word_i,
    input  logic                            fe_sb_rx_valid_i
);
  dnb_rdi_if #(.CFG(CFG)) rdi ();
  dnb_fe_if #(.CFG(CFG)) fe ();
  dnb_phy_ctrl_if #(.CFG(CFG)) pc ();
  dnb_csr_if #(.CFG(CFG)) csr ();
  dnb_sb_msg_if train_tx ();
  dnb_sb_msg_if train_rx ();
  dnb_sb_msg_if link_tx ();
  dnb_sb_msg_if link_rx ();
  dnb_sb_msg_if reg_tx ();
  dnb_sb_msg_if reg_rx ();

  int unsigned link_rx_count;

  assign csr.ctrl = ctrl_i;
  assign link_tx.valid = 1'b0;
  assign link_tx.msg = '0;
  assign reg_tx.valid = 1'b0;
  assign reg_tx.msg = '0;
  assign link_rx.ready = 1'b1;
  assign reg_rx.ready = 1'b1;

  initial link_rx_count = 0;
  always @(posedge lclk_i) begin
    if ((link_rx.valid || reg_rx.valid) && lrst_ni) link_rx_count <= link_rx_count + 1;
  end

  assign fe_tx_word_valid_o = fe.tx_word_valid;
  assign fe_tx_lane_o = fe.tx_lane;
  assign fe_tx_vld_o = fe.tx_vld_lane;
  assign fe_tx_trk_o = fe.tx_trk_lane;
  assign fe_tx_en_o = fe.tx_en;
  assign fe.rx_word_valid = fe_rx_word_valid_i;
  assign fe.rx_lane = fe_rx_lane_i;
  assign fe.rx_vld_lane = fe_rx_vld_i;
  assign fe.rx_trk_lane = fe_rx_trk_i;
  assign fe.rx_clk_lock = fe_rx_clk_lock_i;
  assign fe_rx_clk_trk_o = fe.rx_clk_trk;
  assign fe_rate_o = fe.rate;
  assign fe.pll_lock = fe_pll_lock_i;
  assign fe_tx_eq_o = fe.tx_eq;
  assign fe_rx_eq_o = fe.rx_eq;
  assign fe_sb_tx_word_o = fe.sb_tx_word;
  assign fe_sb_tx_valid_o = fe.sb_tx_valid;
  assign fe.sb_rx_word = fe_sb_rx_word_i;
  assign fe.sb_rx_valid = fe_sb_rx_valid_i;

  dnb_phy #(
      .CFG(CFG)
  ) u_phy (
      .clk_i (lclk_i),
      .rst_ni(lrst_ni),
      .rdi   (rdi.phy_data),
      .fe    (fe.phy),
      .pc    (pc.phy),
      .csr   (csr.phy)
  );

  dnb_ltsm #(
      .CFG(CFG)
  ) u_ltsm (
      .clk_i (lclk_i),
      .rst_ni(lrst_ni),
      .phy   (pc.ltsm),
      .fe    (fe.ltsm),
      .rdi   (rdi.ltsm),
      .sb_tx (train_tx.src),
      .sb_rx (train_rx.dst),
      .csr   (csr.ltsm)
  );

  dnb_sb_ctrl #(
      .CFG(CFG)
  ) u_sb (
      .clk_i    (lclk_i),
      .rst_ni   (lrst_ni),
      .sb_clk_i (sbclk_i),
      .sb_rst_ni(sbrst_ni),
      .train_tx (train_tx.dst),
      .link_tx  (link_tx.dst),
      .reg_tx   (reg_tx.dst),
      .train_rx (train_rx.src),
      .link_rx  (link_rx.src),
      .reg_rx   (reg_rx.src),
      .fe       (fe.sb),
      .csr      (csr.sb)
  );
endmodule
