// dnb_d2d_top: Danube-D2D die-to-die link controller, one die. Flat ports grouped by interface
// (integration section of the specification); inside, every unit is joined through the
// specification's interfaces: protocol TX and RX bridges and their tracker on the FDI, the
// adapter between the FDI and the RDI, the logical PHY and the LTSM on the RDI and the front end,
// the sideband controller with one queue pair per message class, and the register block.
// Clocks: lclk (link, 500 MHz), aclk (AXI, 500 MHz, asynchronous), pclk (APB, 100 MHz), sbclk
// (sideband, 100 MHz). Each reset input is synchronized in its own domain; all four together at
// power-up. A reset of the AXI or link domain alone resets the protocol layer (bridges and
// tracker) as a whole on both its clocks and takes the link down on both dies (integration
// section, resets).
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

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  // Resets ------------------------------------------------------------------------------------
  logic lrst_n;
  logic arst_n;
  logic prst_n;
  logic sbrst_n;

  dnb_reset_sync #(
      .STAGES(2)
  ) u_lrst (
      .clk_i (lclk_i),
      .rst_ni(lrst_ni),
      .rst_no(lrst_n)
  );
  dnb_reset_sync #(
      .STAGES(2)
  ) u_arst (
      .clk_i (aclk_i),
      .rst_ni(arst_ni),
      .rst_no(arst_n)
  );
  // The protocol layer is reset as a whole, on both clocks, by either the AXI or the link
  // reset: each request also crosses into the other domain through its own synchronizer, so
  // both sides of every asynchronous FIFO between the bridges' aclk and lclk parts are reset
  // together. The AXI reset in the link domain is also the adapter's protocol reset.
  logic arst_l_n;  // AXI reset request, synchronized into lclk
  logic lrst_a_n;  // link reset request, synchronized into aclk
  logic prot_lrst_n;  // bridges' lclk side
  logic prot_arst_n;  // bridges' aclk side and the tracker

  dnb_reset_sync #(
      .STAGES(2)
  ) u_arst_l (
      .clk_i (lclk_i),
      .rst_ni(arst_ni),
      .rst_no(arst_l_n)
  );
  dnb_reset_sync #(
      .STAGES(2)
  ) u_lrst_a (
      .clk_i (aclk_i),
      .rst_ni(lrst_ni),
      .rst_no(lrst_a_n)
  );

  assign prot_lrst_n = lrst_n && arst_l_n;
  assign prot_arst_n = arst_n && lrst_a_n;

  // Port gate. The cells behind the subordinate and stream input ports show ready while in
  // reset, and the port's reset request (arst_ni) releases two to three aclk cycles before the
  // synchronized reset of the bridges; AXI4 lets a manager raise AWVALID, WVALID or ARVALID (a
  // stream source TVALID) at the first edge after the release, and a handshake taken by a cell
  // in reset would be lost. So these ports show ready low, and their valids are masked, while
  // the bridges' AXI side is in reset (also during a reset of the link domain alone) and in
  // the first cycle after it.
  logic port_live_q;

  always_ff @(posedge aclk_i) begin
    if (!prot_arst_n) begin
      port_live_q <= 1'b0;
    end else begin
      port_live_q <= 1'b1;
    end
  end

  dnb_reset_sync #(
      .STAGES(2)
  ) u_prst (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .rst_no(prst_n)
  );
  dnb_reset_sync #(
      .STAGES(2)
  ) u_sbrst (
      .clk_i (sbclk_i),
      .rst_ni(sbrst_ni),
      .rst_no(sbrst_n)
  );

  // Interfaces ----------------------------------------------------------------------------------
  dnb_axi_if #(
      .ID_BITS  (IDW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) s_axi ();
  dnb_axi_if #(
      .ID_BITS  (MIDW),
      .ADDR_BITS(AW),
      .DATA_BITS(DW)
  ) m_axi ();
  dnb_axis_if #(
      .DATA_BITS(SW),
      .DEST_BITS(DESTW),
      .USER_BITS(USERW)
  ) s_axis ();
  dnb_axis_if #(
      .DATA_BITS(SW),
      .DEST_BITS(DESTW),
      .USER_BITS(USERW)
  ) m_axis ();
  dnb_apb_if #(.ADDR_BITS(12)) apb ();
  dnb_trk_if #(.CFG(CFG)) trk ();
  dnb_fdi_if #(.CFG(CFG)) fdi ();
  dnb_rdi_if #(.CFG(CFG)) rdi ();
  dnb_phy_ctrl_if #(.CFG(CFG)) pc ();
  dnb_fe_if #(.CFG(CFG)) fe ();
  dnb_csr_if #(.CFG(CFG)) csr ();
  dnb_sb_msg_if sb_train_tx ();
  dnb_sb_msg_if sb_train_rx ();
  dnb_sb_msg_if sb_link_tx ();
  dnb_sb_msg_if sb_link_rx ();
  dnb_sb_msg_if sb_reg_tx ();
  dnb_sb_msg_if sb_reg_rx ();

  // Flat ports to interfaces ---------------------------------------------------------------------
  // AXI4 subordinate.
  assign s_axi.aw_id = s_axi_awid;
  assign s_axi.aw_addr = s_axi_awaddr;
  assign s_axi.aw_len = s_axi_awlen;
  assign s_axi.aw_size = s_axi_awsize;
  assign s_axi.aw_burst = s_axi_awburst;
  assign s_axi.aw_lock = s_axi_awlock;
  assign s_axi.aw_cache = s_axi_awcache;
  assign s_axi.aw_prot = s_axi_awprot;
  assign s_axi.aw_qos = s_axi_awqos;
  assign s_axi.aw_region = s_axi_awregion;
  assign s_axi.aw_valid = s_axi_awvalid && port_live_q;
  assign s_axi_awready = s_axi.aw_ready && port_live_q;
  assign s_axi.w_data = s_axi_wdata;
  assign s_axi.w_strb = s_axi_wstrb;
  assign s_axi.w_last = s_axi_wlast;
  assign s_axi.w_valid = s_axi_wvalid && port_live_q;
  assign s_axi_wready = s_axi.w_ready && port_live_q;
  assign s_axi_bid = s_axi.b_id;
  assign s_axi_bresp = s_axi.b_resp;
  assign s_axi_bvalid = s_axi.b_valid;
  assign s_axi.b_ready = s_axi_bready;
  assign s_axi.ar_id = s_axi_arid;
  assign s_axi.ar_addr = s_axi_araddr;
  assign s_axi.ar_len = s_axi_arlen;
  assign s_axi.ar_size = s_axi_arsize;
  assign s_axi.ar_burst = s_axi_arburst;
  assign s_axi.ar_lock = s_axi_arlock;
  assign s_axi.ar_cache = s_axi_arcache;
  assign s_axi.ar_prot = s_axi_arprot;
  assign s_axi.ar_qos = s_axi_arqos;
  assign s_axi.ar_region = s_axi_arregion;
  assign s_axi.ar_valid = s_axi_arvalid && port_live_q;
  assign s_axi_arready = s_axi.ar_ready && port_live_q;
  assign s_axi_rid = s_axi.r_id;
  assign s_axi_rdata = s_axi.r_data;
  assign s_axi_rresp = s_axi.r_resp;
  assign s_axi_rlast = s_axi.r_last;
  assign s_axi_rvalid = s_axi.r_valid;
  assign s_axi.r_ready = s_axi_rready;
  // AXI4 manager.
  assign m_axi_awid = m_axi.aw_id;
  assign m_axi_awaddr = m_axi.aw_addr;
  assign m_axi_awlen = m_axi.aw_len;
  assign m_axi_awsize = m_axi.aw_size;
  assign m_axi_awburst = m_axi.aw_burst;
  assign m_axi_awlock = m_axi.aw_lock;
  assign m_axi_awcache = m_axi.aw_cache;
  assign m_axi_awprot = m_axi.aw_prot;
  assign m_axi_awqos = m_axi.aw_qos;
  assign m_axi_awregion = m_axi.aw_region;
  assign m_axi_awvalid = m_axi.aw_valid;
  assign m_axi.aw_ready = m_axi_awready;
  assign m_axi_wdata = m_axi.w_data;
  assign m_axi_wstrb = m_axi.w_strb;
  assign m_axi_wlast = m_axi.w_last;
  assign m_axi_wvalid = m_axi.w_valid;
  assign m_axi.w_ready = m_axi_wready;
  assign m_axi.b_id = m_axi_bid;
  assign m_axi.b_resp = m_axi_bresp;
  assign m_axi.b_valid = m_axi_bvalid;
  assign m_axi_bready = m_axi.b_ready;
  assign m_axi_arid = m_axi.ar_id;
  assign m_axi_araddr = m_axi.ar_addr;
  assign m_axi_arlen = m_axi.ar_len;
  assign m_axi_arsize = m_axi.ar_size;
  assign m_axi_arburst = m_axi.ar_burst;
  assign m_axi_arlock = m_axi.ar_lock;
  assign m_axi_arcache = m_axi.ar_cache;
  assign m_axi_arprot = m_axi.ar_prot;
  assign m_axi_arqos = m_axi.ar_qos;
  assign m_axi_arregion = m_axi.ar_region;
  assign m_axi_arvalid = m_axi.ar_valid;
  assign m_axi.ar_ready = m_axi_arready;
  assign m_axi.r_id = m_axi_rid;
  assign m_axi.r_data = m_axi_rdata;
  assign m_axi.r_resp = m_axi_rresp;
  assign m_axi.r_last = m_axi_rlast;
  assign m_axi.r_valid = m_axi_rvalid;
  assign m_axi_rready = m_axi.r_ready;
  // AXI4-Stream.
  assign s_axis.t_data = s_axis_tdata;
  assign s_axis.t_keep = s_axis_tkeep;
  assign s_axis.t_last = s_axis_tlast;
  assign s_axis.t_dest = s_axis_tdest;
  assign s_axis.t_user = s_axis_tuser;
  assign s_axis.t_valid = s_axis_tvalid && port_live_q;
  assign s_axis_tready = s_axis.t_ready && port_live_q;
  assign m_axis_tdata = m_axis.t_data;
  assign m_axis_tkeep = m_axis.t_keep;
  assign m_axis_tlast = m_axis.t_last;
  assign m_axis_tdest = m_axis.t_dest;
  assign m_axis_tuser = m_axis.t_user;
  assign m_axis_tvalid = m_axis.t_valid;
  assign m_axis.t_ready = m_axis_tready;
  // APB4.
  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;
  // Front end.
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

  // Units ---------------------------------------------------------------------------------------
  // Protocol layer: TX bridge (AXI subordinate requests, AXI manager responses, stream in) and
  // RX bridge (AXI manager requests, AXI subordinate responses, stream out) with the tracker.
  logic                                                            prot_live;
  logic                                                            prot_hold;
  logic                                                            prot_w_open;
  logic                                                            prot_mgr_aw;
  logic [                MIDW-1:0]                                 prot_mgr_aw_tag;
  logic                                                            prot_mgr_ar;
  logic [                MIDW-1:0]                                 prot_mgr_ar_tag;
  logic [    dnb_pkg::NUM_ERR-1:0]                                 prot_tx_err;
  logic [    dnb_pkg::NUM_ERR-1:0]                                 prot_rx_err;
  // The partner's receive pools from the adapter's parameter exchange: the TX bridge's credit
  // gate never uses more than them.
  logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] adp_partner_pool;

  dnb_prot_tx #(
      .CFG(CFG)
  ) u_prot_tx (
      .clk_a_i       (aclk_i),
      .rst_a_ni      (prot_arst_n),
      .clk_l_i       (lclk_i),
      .rst_l_ni      (prot_lrst_n),
      .s_axi         (s_axi),
      .m_axi         (m_axi),
      .s_axis        (s_axis),
      .fdi           (fdi),
      .trk           (trk),
      .live_i        (prot_live),
      .hold_i        (prot_hold),
      .w_open_o      (prot_w_open),
      .mgr_aw_i      (prot_mgr_aw),
      .mgr_aw_tag_i  (prot_mgr_aw_tag),
      .mgr_ar_i      (prot_mgr_ar),
      .mgr_ar_tag_i  (prot_mgr_ar_tag),
      .partner_pool_i(adp_partner_pool),
      .err_o         (prot_tx_err)
  );

  dnb_prot_rx #(
      .CFG(CFG)
  ) u_prot_rx (
      .clk_a_i         (aclk_i),
      .rst_a_ni        (prot_arst_n),
      .clk_l_i         (lclk_i),
      .rst_l_ni        (prot_lrst_n),
      .s_axi           (s_axi),
      .m_axi           (m_axi),
      .m_axis          (m_axis),
      .fdi             (fdi),
      .trk             (trk),
      .w_open_i        (prot_w_open),
      .live_o          (prot_live),
      .hold_o          (prot_hold),
      .mgr_aw_o        (prot_mgr_aw),
      .mgr_aw_tag_o    (prot_mgr_aw_tag),
      .mgr_ar_o        (prot_mgr_ar),
      .mgr_ar_tag_o    (prot_mgr_ar_tag),
      .wr_outstanding_o(csr.prot_wr_outstanding),
      .rd_outstanding_o(csr.prot_rd_outstanding),
      .err_o           (prot_rx_err)
  );

  // Request tracker (aclk): ID remap for the TX bridge, completion and drain for the RX bridge.
  dnb_prot_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk_i (aclk_i),
      .rst_ni(prot_arst_n),
      .trk   (trk)
  );

  assign csr.prot_err = prot_tx_err | prot_rx_err;

  // Die-to-die adapter between the FDI and the RDI.
  dnb_adapter #(
      .CFG(CFG)
  ) u_adapter (
      .clk_i         (lclk_i),
      .rst_ni        (lrst_n),
      .prot_reset_i  (!arst_l_n),
      .fdi           (fdi),
      .rdi           (rdi),
      .sb_tx         (sb_link_tx),
      .sb_rx         (sb_link_rx),
      .csr           (csr),
      .partner_pool_o(adp_partner_pool)
  );

  // Logical PHY: the RDI data path onto the front-end lanes.
  dnb_phy #(
      .CFG(CFG)
  ) u_phy (
      .clk_i (lclk_i),
      .rst_ni(lrst_n),
      .rdi   (rdi),
      .fe    (fe),
      .pc    (pc),
      .csr   (csr)
  );

  // Link training state machine: answers the RDI state requests, controls the PHY.
  dnb_ltsm #(
      .CFG(CFG)
  ) u_ltsm (
      .clk_i (lclk_i),
      .rst_ni(lrst_n),
      .phy   (pc),
      .fe    (fe),
      .rdi   (rdi),
      .sb_tx (sb_train_tx),
      .sb_rx (sb_train_rx),
      .csr   (csr)
  );

  // Sideband controller: one queue pair per message class, packets on the front-end words.
  dnb_sb_ctrl #(
      .CFG(CFG)
  ) u_sb_ctrl (
      .clk_i    (lclk_i),
      .rst_ni   (lrst_n),
      .sb_clk_i (sbclk_i),
      .sb_rst_ni(sbrst_n),
      .train_tx (sb_train_tx),
      .link_tx  (sb_link_tx),
      .reg_tx   (sb_reg_tx),
      .train_rx (sb_train_rx),
      .link_rx  (sb_link_rx),
      .reg_rx   (sb_reg_rx),
      .fe       (fe),
      .csr      (csr)
  );

  // Registers, interrupts and error log behind the APB4 port; remote register access on the
  // sideband register class.
  dnb_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk_i   (pclk_i),
      .prst_ni  (prst_n),
      .apb      (apb),
      .irq_o    (irq_o),
      .lclk_i   (lclk_i),
      .lrst_ni  (lrst_n),
      .csr      (csr),
      .sb_tx    (sb_reg_tx),
      .sb_rx    (sb_reg_rx),
      .link_up_i(fdi.link_up)
  );

endmodule
