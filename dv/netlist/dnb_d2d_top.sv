// dnb_d2d_top (netlist stand-in, make netlist-test only): the RTL top's parameters and flat
// ports (copied from rtl/top/dnb_d2d_top.sv; the implicit .* connection fails the build if
// they differ from the netlist's) around the synthesized RF-control netlist (its top renamed
// dnb_d2d_top_netlist), so that tb_top_e2e runs unchanged with the netlist in place of the
// RTL. It rebuilds the internal signals the bench observes (its probes, flit monitors and
// agent resets) from the netlist's kept unit boundaries (SYNTH_HIERARCHICAL keeps every
// unit's module and ports, named <interface>.<signal> by the front end). Two probes have no
// net in the netlist and read 0: the TX bridge's credit counts (inside the flattened bridge)
// and the LTSM's head hold (removed by synthesis, it drives no output); both feed only
// covergroups, status lines and tests other than the one make netlist-test runs.
// Latency and handshakes: the netlist's.
module dnb_d2d_top #(
    // A shipped configuration by name ("BBDFE" or "RFCTL"), or a whole configuration in CFG.
    parameter string CONFIG = "BBDFE",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned M = CFG.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned W = CFG.LANE_WORD_BITS,
    localparam int unsigned IDW = CFG.AXI_ID_BITS,
    localparam int unsigned AW = CFG.AXI_ADDR_BITS,
    localparam int unsigned DW = CFG.AXI_DATA_BITS,
    localparam int unsigned SW = CFG.STREAM_DATA_BITS,
    localparam int unsigned DESTW = CFG.STREAM_DEST_BITS,
    localparam int unsigned USERW = CFG.STREAM_USER_BITS,
    localparam int unsigned MIDW = dnb_cfg_pkg::tag_bits(CFG)
) (
    // Clocks and resets (active low, synchronized inside).
    input  logic              lclk_i,
    input  logic              lrst_ni,
    input  logic              aclk_i,
    input  logic              arst_ni,
    input  logic              pclk_i,
    input  logic              prst_ni,
    input  logic              sbclk_i,
    input  logic              sbrst_ni,
    // AXI4 subordinate port (aclk): the local SoC's requests to the partner die.
    input  logic [   IDW-1:0] s_axi_awid,
    input  logic [    AW-1:0] s_axi_awaddr,
    input  logic [       7:0] s_axi_awlen,
    input  logic [       2:0] s_axi_awsize,
    input  logic [       1:0] s_axi_awburst,
    input  logic              s_axi_awlock,
    input  logic [       3:0] s_axi_awcache,
    input  logic [       2:0] s_axi_awprot,
    input  logic [       3:0] s_axi_awqos,
    input  logic [       3:0] s_axi_awregion,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [    DW-1:0] s_axi_wdata,
    input  logic [  DW/8-1:0] s_axi_wstrb,
    input  logic              s_axi_wlast,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    output logic [   IDW-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    input  logic [   IDW-1:0] s_axi_arid,
    input  logic [    AW-1:0] s_axi_araddr,
    input  logic [       7:0] s_axi_arlen,
    input  logic [       2:0] s_axi_arsize,
    input  logic [       1:0] s_axi_arburst,
    input  logic              s_axi_arlock,
    input  logic [       3:0] s_axi_arcache,
    input  logic [       2:0] s_axi_arprot,
    input  logic [       3:0] s_axi_arqos,
    input  logic [       3:0] s_axi_arregion,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    output logic [   IDW-1:0] s_axi_rid,
    output logic [    DW-1:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,
    output logic              s_axi_rlast,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,
    // AXI4 manager port (aclk): the partner's requests replayed on the local SoC (ID = tag).
    output logic [  MIDW-1:0] m_axi_awid,
    output logic [    AW-1:0] m_axi_awaddr,
    output logic [       7:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic              m_axi_awlock,
    output logic [       3:0] m_axi_awcache,
    output logic [       2:0] m_axi_awprot,
    output logic [       3:0] m_axi_awqos,
    output logic [       3:0] m_axi_awregion,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,
    output logic [    DW-1:0] m_axi_wdata,
    output logic [  DW/8-1:0] m_axi_wstrb,
    output logic              m_axi_wlast,
    output logic              m_axi_wvalid,
    input  logic              m_axi_wready,
    input  logic [  MIDW-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,
    output logic [  MIDW-1:0] m_axi_arid,
    output logic [    AW-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic              m_axi_arlock,
    output logic [       3:0] m_axi_arcache,
    output logic [       2:0] m_axi_arprot,
    output logic [       3:0] m_axi_arqos,
    output logic [       3:0] m_axi_arregion,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    input  logic [  MIDW-1:0] m_axi_rid,
    input  logic [    DW-1:0] m_axi_rdata,
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,
    // AXI4-Stream input (aclk).
    input  logic [    SW-1:0] s_axis_tdata,
    input  logic [  SW/8-1:0] s_axis_tkeep,
    input  logic              s_axis_tlast,
    input  logic [ DESTW-1:0] s_axis_tdest,
    input  logic [ USERW-1:0] s_axis_tuser,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    // AXI4-Stream output (aclk).
    output logic [    SW-1:0] m_axis_tdata,
    output logic [  SW/8-1:0] m_axis_tkeep,
    output logic              m_axis_tlast,
    output logic [ DESTW-1:0] m_axis_tdest,
    output logic [ USERW-1:0] m_axis_tuser,
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    // APB4 completer (pclk).
    input  logic [      11:0] paddr,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [      31:0] prdata,
    output logic              pready,
    output logic              pslverr,
    // Interrupt (pclk, level).
    output logic              irq_o,
    // Front end, mainband (lclk). Lane p of module m at [(m*PL + p)*W +: W].
    output logic              fe_tx_word_valid_o,
    output logic [M*PL*W-1:0] fe_tx_lane_o,
    output logic [   M*W-1:0] fe_tx_vld_o,
    output logic [   M*W-1:0] fe_tx_trk_o,
    output logic [     M-1:0] fe_tx_en_o,
    input  logic [     M-1:0] fe_rx_word_valid_i,
    input  logic [M*PL*W-1:0] fe_rx_lane_i,
    input  logic [   M*W-1:0] fe_rx_vld_i,
    input  logic [   M*W-1:0] fe_rx_trk_i,
    input  logic [     M-1:0] fe_rx_clk_lock_i,
    // Clock repair: module m's forwarded clock taken from its track lane.
    output logic [     M-1:0] fe_rx_clk_trk_o,
    // Front end, rate, PLL and equalization (lclk).
    output logic [       1:0] fe_rate_o,
    input  logic              fe_pll_lock_i,
    output logic [   M*4-1:0] fe_tx_eq_o,
    output logic [   M*4-1:0] fe_rx_eq_o,
    // Front end, sideband words (sbclk).
    output logic [      31:0] fe_sb_tx_word_o,
    output logic              fe_sb_tx_valid_o,
    input  logic [      31:0] fe_sb_rx_word_i,
    input  logic              fe_sb_rx_valid_i
);

  if (CONFIG != "RFCTL") begin : g_config_check
    $error("the synthesized netlist of make netlist-test is RF-control's");
  end

  dnb_d2d_top_netlist u_nl (.*);

  dnb_csr_if #(.CFG(CFG)) csr ();
  dnb_fdi_if #(.CFG(CFG)) fdi ();
  dnb_rdi_if #(.CFG(CFG)) rdi ();

  // Synchronized resets: the APB domain's from the register block's reset input; the AXI
  // domain's from the tracker's, which is the AXI reset together with the link reset crossed
  // into aclk (equal to the AXI reset whenever both domains are reset together, as the die
  // resets of the bench do).
  logic arst_n;
  logic prst_n;
  assign arst_n = u_nl.u_tracker.rst_ni;
  assign prst_n = u_nl.u_regs.prst_ni;

  assign csr.ltsm_state = dnb_pkg::ltsm_state_e'(u_nl.u_ltsm.\csr.ltsm_state );
  assign csr.ltsm_rate = u_nl.u_ltsm.\csr.ltsm_rate ;
  assign csr.ltsm_half_width = u_nl.u_ltsm.\csr.ltsm_half_width ;
  assign csr.ltsm_reversed = u_nl.u_ltsm.\csr.ltsm_reversed ;
  assign csr.ltsm_lane_fail = u_nl.u_ltsm.\csr.ltsm_lane_fail ;
  assign csr.lsm_state = dnb_pkg::lsm_state_e'(u_nl.u_adapter.\csr.lsm_state );
  assign csr.adp_fmt = dnb_pkg::fmt_e'(u_nl.u_adapter.\csr.adp_fmt );
  assign csr.adp_retry_used = u_nl.u_adapter.\csr.adp_retry_used ;
  assign csr.adp_cnt = u_nl.u_adapter.\csr.adp_cnt ;

  assign fdi.link_up = u_nl.u_adapter.\fdi.link_up ;
  assign fdi.tx_valid = u_nl.u_adapter.\fdi.tx_valid ;
  assign fdi.tx_ready = u_nl.u_adapter.\fdi.tx_ready ;
  assign fdi.tx_hdr = u_nl.u_adapter.\fdi.tx_hdr ;
  assign fdi.rx_hdr = u_nl.u_adapter.\fdi.rx_hdr ;
  assign fdi.rx_count = u_nl.u_adapter.\fdi.rx_count ;

  assign rdi.tx_valid = u_nl.u_adapter.\rdi.tx_valid ;
  assign rdi.tx_ready = u_nl.u_adapter.\rdi.tx_ready ;
  assign rdi.tx_slot = u_nl.u_adapter.\rdi.tx_slot ;
  assign rdi.tx_data = u_nl.u_adapter.\rdi.tx_data ;
  assign rdi.rx_valid = u_nl.u_adapter.\rdi.rx_valid ;
  assign rdi.rx_data = u_nl.u_adapter.\rdi.rx_data ;

  // Unobserved in the netlist (see above).
  if (1) begin : u_prot_tx
    if (1) begin : u_gate
      logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] avail;
      assign avail = '0;
    end
  end
  if (1) begin : u_ltsm
    logic head_hold;
    assign head_hold = 1'b0;
  end

endmodule
