// tb_prot_die: the protocol layer of one die as the protocol tests use it: the TX bridge
// (dnb_prot_tx), the RX bridge (dnb_prot_rx) and their request tracker (dnb_prot_tracker),
// joined as in dnb_d2d_top, with the die's FDI left to the loopback model.
module tb_prot_die #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // AXI clock and reset (synchronized)
    input  logic                              clk_a_i,
    input  logic                              rst_a_ni,
    // Link clock and reset (synchronized)
    input  logic                              clk_l_i,
    input  logic                              rst_l_ni,
    // AXI4 subordinate port (the die's SoC requests)
           dnb_axi_if                         s_axi,
    // AXI4 manager port (the partner's requests replayed)
           dnb_axi_if                         m_axi,
    // AXI4-Stream in and out
           dnb_axis_if                        s_axis,
           dnb_axis_if                        m_axis,
    // FDI
           dnb_fdi_if                         fdi,
    // Error events of both bridges (lclk)
    output logic       [dnb_pkg::NUM_ERR-1:0] err_tx_o,
    output logic       [dnb_pkg::NUM_ERR-1:0] err_rx_o
);
  dnb_trk_if #(.CFG(CFG)) trk ();

  logic                                  live;
  logic                                  hold;
  logic                                  w_open;
  logic [                           7:0] wr_outstanding;
  logic [                           7:0] rd_outstanding;
  logic                                  mgr_aw;
  logic                                  mgr_ar;
  logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_aw_tag;
  logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_ar_tag;

  dnb_prot_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk_i (clk_a_i),
      .rst_ni(rst_a_ni),
      .trk   (trk)
  );

  dnb_prot_tx #(
      .CFG(CFG)
  ) u_prot_tx (
      .clk_a_i     (clk_a_i),
      .rst_a_ni    (rst_a_ni),
      .clk_l_i     (clk_l_i),
      .rst_l_ni    (rst_l_ni),
      .s_axi       (s_axi),
      .m_axi       (m_axi),
      .s_axis      (s_axis),
      .fdi         (fdi),
      .trk         (trk),
      .live_i      (live),
      .hold_i      (hold),
      .w_open_o    (w_open),
      .mgr_aw_i    (mgr_aw),
      .mgr_aw_tag_i(mgr_aw_tag),
      .mgr_ar_i    (mgr_ar),
      .mgr_ar_tag_i(mgr_ar_tag),
      .err_o       (err_tx_o)
  );

  dnb_prot_rx #(
      .CFG(CFG)
  ) u_prot_rx (
      .clk_a_i         (clk_a_i),
      .rst_a_ni        (rst_a_ni),
      .clk_l_i         (clk_l_i),
      .rst_l_ni        (rst_l_ni),
      .s_axi           (s_axi),
      .m_axi           (m_axi),
      .m_axis          (m_axis),
      .fdi             (fdi),
      .trk             (trk),
      .w_open_i        (w_open),
      .live_o          (live),
      .hold_o          (hold),
      .mgr_aw_o        (mgr_aw),
      .mgr_aw_tag_o    (mgr_aw_tag),
      .mgr_ar_o        (mgr_ar),
      .mgr_ar_tag_o    (mgr_ar_tag),
      .wr_outstanding_o(wr_outstanding),
      .rd_outstanding_o(rd_outstanding),
      .err_o           (err_rx_o)
  );
endmodule
