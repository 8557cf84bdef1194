// tb_top_e2e: end-to-end bench: two dnb_d2d_top dies (die A = 0, die B = 1) back to back
// through the front-end and channel device models (dnb_fe_pair, a 6-cycle channel), with AXI4,
// AXI4-Stream and APB agents on both dies (dnb_env_pkg), AXI4 and AXI4-Stream protocol
// checkers on every port (each also checks that nothing is left outstanding at the end), the
// FDI checker bound into both adapters (dnb_env_bind), the probes of the covergroups and the
// flit monitors on each die's RDI (dnb_e2e_flit_mon). Each die's fe_rx_clk_trk_o (clock repair)
// drives the channel model that feeds it; a rewrite monitor per die (dnb_e2e_rdi_rewrite) can
// force a rewritten flit onto the die's RDI receive data when a test asks for it, and a
// corrupter per die (dnb_e2e_rdi_corrupt) one bit of a chosen flit.
// CONFIG selects the shipped configuration ("BBDFE" or "RFCTL"); +test=<name> selects the test
// (dnb_e2e_test_factory).
// Clocks, both dies sharing them: periods in ps from +lclk_ps= (2000: 500 MHz), +aclk_ps=
// (2000, started 600 ps after lclk), +pclk_ps= (10000) and +sbclk_ps= (10000, started 3 ns
// after pclk); a test sets an AXI clock of another frequency (for example 2053 ps, 487 MHz)
// and APB and sideband clocks unrelated to it. A cycle watchdog on lclk ends a hung test.
module tb_top_e2e #(
    parameter string CONFIG = "BBDFE"
);
  import dnb_axi_agent_pkg::*;
  import dnb_env_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned W = CFG.LANE_WORD_BITS;
  localparam int unsigned IDW = CFG.AXI_ID_BITS;
  localparam int unsigned AW = CFG.AXI_ADDR_BITS;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned DESTW = CFG.STREAM_DEST_BITS;
  localparam int unsigned USERW = CFG.STREAM_USER_BITS;
  localparam int unsigned MIDW = dnb_cfg_pkg::tag_bits(CFG);
  localparam int unsigned WATCHDOG_CYCLES = 1500000;
  localparam int unsigned RESET_EDGES = 3;  // reset synchronizer stages + 1
  localparam int unsigned FLIT_SLOTS = dnb_cfg_pkg::flit_slots(CFG);

  typedef dnb_e2e_env#(
      .IDW(IDW),
      .AW(AW),
      .DW(DW),
      .MIDW(MIDW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) env_t;
  typedef dnb_e2e_test#(
      .IDW(IDW),
      .AW(AW),
      .DW(DW),
      .MIDW(MIDW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) test_t;
  typedef dnb_e2e_test_factory#(
      .IDW(IDW),
      .AW(AW),
      .DW(DW),
      .MIDW(MIDW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) factory_t;

  // Clocks ------------------------------------------------------------------------------------
  logic lclk;
  logic aclk;
  logic pclk;
  logic sbclk;

  int unsigned lclk_ps;
  int unsigned aclk_ps;
  int unsigned pclk_ps;
  int unsigned sbclk_ps;

  initial begin
    if (!$value$plusargs("lclk_ps=%d", lclk_ps)) lclk_ps = 2000;
    if (!$value$plusargs("aclk_ps=%d", aclk_ps)) aclk_ps = 2000;
    if (!$value$plusargs("pclk_ps=%d", pclk_ps)) pclk_ps = 10000;
    if (!$value$plusargs("sbclk_ps=%d", sbclk_ps)) sbclk_ps = 10000;
  end

  // Each clock: high for half its period (rounded down), low for the rest.
  initial begin
    lclk = 1'b0;
    #1ps;
    forever begin
      #((lclk_ps - lclk_ps / 2) * 1ps) lclk = 1'b1;
      #((lclk_ps / 2) * 1ps) lclk = 1'b0;
    end
  end
  initial begin
    aclk = 1'b0;
    #601ps;
    forever begin
      #((aclk_ps - aclk_ps / 2) * 1ps) aclk = 1'b1;
      #((aclk_ps / 2) * 1ps) aclk = 1'b0;
    end
  end
  initial begin
    pclk = 1'b0;
    #1ps;
    forever begin
      #((pclk_ps - pclk_ps / 2) * 1ps) pclk = 1'b1;
      #((pclk_ps / 2) * 1ps) pclk = 1'b0;
    end
  end
  initial begin
    sbclk = 1'b0;
    #3001ps;
    forever begin
      #((sbclk_ps - sbclk_ps / 2) * 1ps) sbclk = 1'b1;
      #((sbclk_ps / 2) * 1ps) sbclk = 1'b0;
    end
  end

  dnb_e2e_ctrl_if ctrl (.clk_i(lclk));
  // No AXI domain is reset alone unless a test asks for it.
  initial ctrl.axi_rst_n = 2'b11;
  initial ctrl.chk_rst_n = 2'b11;
  initial ctrl.chk_on_request = 2'b00;

  // Front-end ports of both dies
  logic [1:0]             irq;
  logic [1:0]             fe_tx_word_valid;
  logic [1:0][M*PL*W-1:0] fe_tx_lane;
  logic [1:0][   M*W-1:0] fe_tx_vld;
  logic [1:0][   M*W-1:0] fe_tx_trk;
  logic [1:0][     M-1:0] fe_tx_en;
  logic [1:0][     M-1:0] fe_rx_word_valid;
  logic [1:0][M*PL*W-1:0] fe_rx_lane;
  logic [1:0][   M*W-1:0] fe_rx_vld;
  logic [1:0][   M*W-1:0] fe_rx_trk;
  logic [1:0][     M-1:0] fe_rx_clk_lock;
  logic [1:0][     M-1:0] fe_rx_clk_trk;
  logic [1:0][       1:0] fe_rate;
  logic [1:0]             fe_pll_lock;
  logic [1:0][   M*4-1:0] fe_tx_eq;
  logic [1:0][   M*4-1:0] fe_rx_eq;
  logic [1:0][      31:0] fe_sb_tx_word;
  logic [1:0]             fe_sb_tx_valid;
  logic [1:0][      31:0] fe_sb_rx_word;
  logic [1:0]             fe_sb_rx_valid;

  // The two dies ------------------------------------------------------------------------------
  for (genvar d = 0; d < 2; d++) begin : g_die
    // The die's reset (both dies, or this one alone). The agents and checkers follow the
    // die's synchronized resets (the reset the design's ports obey, a few cycles after the
    // request), and are also held in reset until the request has been low for three clock
    // edges, so nothing is sampled from the synchronizers' random initial state. (The request
    // itself would put the agents into reset before the design and drop their valids under
    // it.)
    logic       die_rst_n;
    logic       axi_dom_rst_n;  // the die's AXI domain: the die's reset or its own
    logic [1:0] a_rst_cycles;  // bench-only counters of request cycles, cleared at time 0
    logic [1:0] p_rst_cycles;
    logic       a_rst_n;
    logic       p_rst_n;
    assign die_rst_n = ctrl.rst_n && ctrl.die_rst_n[d];
    assign axi_dom_rst_n = die_rst_n && ctrl.axi_rst_n[d];
    // After three clock edges with the request low, the synchronizer chain (two stages) holds
    // the request whatever its initial state.
    initial a_rst_cycles = '0;
    initial p_rst_cycles = '0;
    always @(posedge aclk) begin
      if (!axi_dom_rst_n && a_rst_cycles != 2'd3) a_rst_cycles <= a_rst_cycles + 2'd1;
    end
    always @(posedge pclk) begin
      if (!die_rst_n && p_rst_cycles != 2'd3) p_rst_cycles <= p_rst_cycles + 2'd1;
    end
    assign a_rst_n = u_dut.arst_n && (a_rst_cycles == 2'd3);
    assign p_rst_n = u_dut.prst_n && (p_rst_cycles == 2'd3);
    // The AXI checkers' reset: the ports' reset, or from the reset request on when the test
    // asks for it (ctrl.chk_rst_n), or the request itself (ctrl.chk_on_request: the checkers
    // then leave reset with the request's release, not the synchronizer's).
    logic chk_rst_n;
    logic chk_port_rst_n;  // the ports' reset, or the request itself
    assign chk_port_rst_n = ctrl.chk_on_request[d] ? (axi_dom_rst_n && (a_rst_cycles == 2'd3)) :
        a_rst_n;
    assign chk_rst_n = chk_port_rst_n && ctrl.chk_rst_n[d];

    // Agent-side interfaces of the die, on the die's synchronized resets (the reset the
    // design's ports obey).
    dnb_axi_vif #(
        .ID_BITS  (IDW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW)
    ) s_axi (
        .clk_i (aclk),
        .rst_ni(a_rst_n)
    );
    dnb_axi_vif #(
        .ID_BITS  (MIDW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW)
    ) m_axi (
        .clk_i (aclk),
        .rst_ni(a_rst_n)
    );
    dnb_axis_vif #(
        .DATA_BITS(DW),
        .DEST_BITS(DESTW),
        .USER_BITS(USERW)
    ) s_axis (
        .clk_i (aclk),
        .rst_ni(a_rst_n)
    );
    dnb_axis_vif #(
        .DATA_BITS(DW),
        .DEST_BITS(DESTW),
        .USER_BITS(USERW)
    ) m_axis (
        .clk_i (aclk),
        .rst_ni(a_rst_n)
    );
    dnb_apb_vif apb (
        .clk_i (pclk),
        .rst_ni(p_rst_n)
    );
    dnb_e2e_probe_if probe (.clk_i(lclk));

    dnb_d2d_top #(
        .CONFIG(CONFIG)
    ) u_dut (
        .lclk_i            (lclk),
        .lrst_ni           (die_rst_n),
        .aclk_i            (aclk),
        .arst_ni           (axi_dom_rst_n),
        .pclk_i            (pclk),
        .prst_ni           (die_rst_n),
        .sbclk_i           (sbclk),
        .sbrst_ni          (die_rst_n),
        .s_axi_awid        (s_axi.aw_id),
        .s_axi_awaddr      (s_axi.aw_addr),
        .s_axi_awlen       (s_axi.aw_len),
        .s_axi_awsize      (s_axi.aw_size),
        .s_axi_awburst     (s_axi.aw_burst),
        .s_axi_awlock      (s_axi.aw_lock),
        .s_axi_awcache     (s_axi.aw_cache),
        .s_axi_awprot      (s_axi.aw_prot),
        .s_axi_awqos       (s_axi.aw_qos),
        .s_axi_awregion    (s_axi.aw_region),
        .s_axi_awvalid     (s_axi.aw_valid),
        .s_axi_awready     (s_axi.aw_ready),
        .s_axi_wdata       (s_axi.w_data),
        .s_axi_wstrb       (s_axi.w_strb),
        .s_axi_wlast       (s_axi.w_last),
        .s_axi_wvalid      (s_axi.w_valid),
        .s_axi_wready      (s_axi.w_ready),
        .s_axi_bid         (s_axi.b_id),
        .s_axi_bresp       (s_axi.b_resp),
        .s_axi_bvalid      (s_axi.b_valid),
        .s_axi_bready      (s_axi.b_ready),
        .s_axi_arid        (s_axi.ar_id),
        .s_axi_araddr      (s_axi.ar_addr),
        .s_axi_arlen       (s_axi.ar_len),
        .s_axi_arsize      (s_axi.ar_size),
        .s_axi_arburst     (s_axi.ar_burst),
        .s_axi_arlock      (s_axi.ar_lock),
        .s_axi_arcache     (s_axi.ar_cache),
        .s_axi_arprot      (s_axi.ar_prot),
        .s_axi_arqos       (s_axi.ar_qos),
        .s_axi_arregion    (s_axi.ar_region),
        .s_axi_arvalid     (s_axi.ar_valid),
        .s_axi_arready     (s_axi.ar_ready),
        .s_axi_rid         (s_axi.r_id),
        .s_axi_rdata       (s_axi.r_data),
        .s_axi_rresp       (s_axi.r_resp),
        .s_axi_rlast       (s_axi.r_last),
        .s_axi_rvalid      (s_axi.r_valid),
        .s_axi_rready      (s_axi.r_ready),
        .m_axi_awid        (m_axi.aw_id),
        .m_axi_awaddr      (m_axi.aw_addr),
        .m_axi_awlen       (m_axi.aw_len),
        .m_axi_awsize      (m_axi.aw_size),
        .m_axi_awburst     (m_axi.aw_burst),
        .m_axi_awlock      (m_axi.aw_lock),
        .m_axi_awcache     (m_axi.aw_cache),
        .m_axi_awprot      (m_axi.aw_prot),
        .m_axi_awqos       (m_axi.aw_qos),
        .m_axi_awregion    (m_axi.aw_region),
        .m_axi_awvalid     (m_axi.aw_valid),
        .m_axi_awready     (m_axi.aw_ready),
        .m_axi_wdata       (m_axi.w_data),
        .m_axi_wstrb       (m_axi.w_strb),
        .m_axi_wlast       (m_axi.w_last),
        .m_axi_wvalid      (m_axi.w_valid),
        .m_axi_wready      (m_axi.w_ready),
        .m_axi_bid         (m_axi.b_id),
        .m_axi_bresp       (m_axi.b_resp),
        .m_axi_bvalid      (m_axi.b_valid),
        .m_axi_bready      (m_axi.b_ready),
        .m_axi_arid        (m_axi.ar_id),
        .m_axi_araddr      (m_axi.ar_addr),
        .m_axi_arlen       (m_axi.ar_len),
        .m_axi_arsize      (m_axi.ar_size),
        .m_axi_arburst     (m_axi.ar_burst),
        .m_axi_arlock      (m_axi.ar_lock),
        .m_axi_arcache     (m_axi.ar_cache),
        .m_axi_arprot      (m_axi.ar_prot),
        .m_axi_arqos       (m_axi.ar_qos),
        .m_axi_arregion    (m_axi.ar_region),
        .m_axi_arvalid     (m_axi.ar_valid),
        .m_axi_arready     (m_axi.ar_ready),
        .m_axi_rid         (m_axi.r_id),
        .m_axi_rdata       (m_axi.r_data),
        .m_axi_rresp       (m_axi.r_resp),
        .m_axi_rlast       (m_axi.r_last),
        .m_axi_rvalid      (m_axi.r_valid),
        .m_axi_rready      (m_axi.r_ready),
        .s_axis_tdata      (s_axis.t_data),
        .s_axis_tkeep      (s_axis.t_keep),
        .s_axis_tlast      (s_axis.t_last),
        .s_axis_tdest      (s_axis.t_dest),
        .s_axis_tuser      (s_axis.t_user),
        .s_axis_tvalid     (s_axis.t_valid),
        .s_axis_tready     (s_axis.t_ready),
        .m_axis_tdata      (m_axis.t_data),
        .m_axis_tkeep      (m_axis.t_keep),
        .m_axis_tlast      (m_axis.t_last),
        .m_axis_tdest      (m_axis.t_dest),
        .m_axis_tuser      (m_axis.t_user),
        .m_axis_tvalid     (m_axis.t_valid),
        .m_axis_tready     (m_axis.t_ready),
        .paddr             (apb.paddr),
        .psel              (apb.psel),
        .penable           (apb.penable),
        .pwrite            (apb.pwrite),
        .pwdata            (apb.pwdata),
        .pstrb             (apb.pstrb),
        .pprot             (apb.pprot),
        .prdata            (apb.prdata),
        .pready            (apb.pready),
        .pslverr           (apb.pslverr),
        .irq_o             (irq[d]),
        .fe_tx_word_valid_o(fe_tx_word_valid[d]),
        .fe_tx_lane_o      (fe_tx_lane[d]),
        .fe_tx_vld_o       (fe_tx_vld[d]),
        .fe_tx_trk_o       (fe_tx_trk[d]),
        .fe_tx_en_o        (fe_tx_en[d]),
        .fe_rx_word_valid_i(fe_rx_word_valid[d]),
        .fe_rx_lane_i      (fe_rx_lane[d]),
        .fe_rx_vld_i       (fe_rx_vld[d]),
        .fe_rx_trk_i       (fe_rx_trk[d]),
        .fe_rx_clk_lock_i  (fe_rx_clk_lock[d]),
        .fe_rx_clk_trk_o   (fe_rx_clk_trk[d]),
        .fe_rate_o         (fe_rate[d]),
        .fe_pll_lock_i     (fe_pll_lock[d]),
        .fe_tx_eq_o        (fe_tx_eq[d]),
        .fe_rx_eq_o        (fe_rx_eq[d]),
        .fe_sb_tx_word_o   (fe_sb_tx_word[d]),
        .fe_sb_tx_valid_o  (fe_sb_tx_valid[d]),
        .fe_sb_rx_word_i   (fe_sb_rx_word[d]),
        .fe_sb_rx_valid_i  (fe_sb_rx_valid[d])
    );

    // Protocol checkers on every AXI4 and AXI4-Stream port, on chk_rst_n.
    dnb_axi_chk #(
        .ID_BITS  (IDW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW),
        .END_CHECK(1'b1),
        .NAME     (d == 0 ? "A.s_axi" : "B.s_axi")
    ) u_chk_s_axi (
        .clk_i    (aclk),
        .rst_ni   (chk_rst_n),
        .aw_id    (s_axi.aw_id),
        .aw_addr  (s_axi.aw_addr),
        .aw_len   (s_axi.aw_len),
        .aw_size  (s_axi.aw_size),
        .aw_burst (s_axi.aw_burst),
        .aw_lock  (s_axi.aw_lock),
        .aw_cache (s_axi.aw_cache),
        .aw_prot  (s_axi.aw_prot),
        .aw_qos   (s_axi.aw_qos),
        .aw_region(s_axi.aw_region),
        .aw_valid (s_axi.aw_valid),
        .aw_ready (s_axi.aw_ready),
        .w_data   (s_axi.w_data),
        .w_strb   (s_axi.w_strb),
        .w_last   (s_axi.w_last),
        .w_valid  (s_axi.w_valid),
        .w_ready  (s_axi.w_ready),
        .b_id     (s_axi.b_id),
        .b_resp   (s_axi.b_resp),
        .b_valid  (s_axi.b_valid),
        .b_ready  (s_axi.b_ready),
        .ar_id    (s_axi.ar_id),
        .ar_addr  (s_axi.ar_addr),
        .ar_len   (s_axi.ar_len),
        .ar_size  (s_axi.ar_size),
        .ar_burst (s_axi.ar_burst),
        .ar_lock  (s_axi.ar_lock),
        .ar_cache (s_axi.ar_cache),
        .ar_prot  (s_axi.ar_prot),
        .ar_qos   (s_axi.ar_qos),
        .ar_region(s_axi.ar_region),
        .ar_valid (s_axi.ar_valid),
        .ar_ready (s_axi.ar_ready),
        .r_id     (s_axi.r_id),
        .r_data   (s_axi.r_data),
        .r_resp   (s_axi.r_resp),
        .r_last   (s_axi.r_last),
        .r_valid  (s_axi.r_valid),
        .r_ready  (s_axi.r_ready)
    );

    dnb_axi_chk #(
        .ID_BITS  (MIDW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW),
        .END_CHECK(1'b1),
        .NAME     (d == 0 ? "A.m_axi" : "B.m_axi")
    ) u_chk_m_axi (
        .clk_i    (aclk),
        .rst_ni   (chk_rst_n),
        .aw_id    (m_axi.aw_id),
        .aw_addr  (m_axi.aw_addr),
        .aw_len   (m_axi.aw_len),
        .aw_size  (m_axi.aw_size),
        .aw_burst (m_axi.aw_burst),
        .aw_lock  (m_axi.aw_lock),
        .aw_cache (m_axi.aw_cache),
        .aw_prot  (m_axi.aw_prot),
        .aw_qos   (m_axi.aw_qos),
        .aw_region(m_axi.aw_region),
        .aw_valid (m_axi.aw_valid),
        .aw_ready (m_axi.aw_ready),
        .w_data   (m_axi.w_data),
        .w_strb   (m_axi.w_strb),
        .w_last   (m_axi.w_last),
        .w_valid  (m_axi.w_valid),
        .w_ready  (m_axi.w_ready),
        .b_id     (m_axi.b_id),
        .b_resp   (m_axi.b_resp),
        .b_valid  (m_axi.b_valid),
        .b_ready  (m_axi.b_ready),
        .ar_id    (m_axi.ar_id),
        .ar_addr  (m_axi.ar_addr),
        .ar_len   (m_axi.ar_len),
        .ar_size  (m_axi.ar_size),
        .ar_burst (m_axi.ar_burst),
        .ar_lock  (m_axi.ar_lock),
        .ar_cache (m_axi.ar_cache),
        .ar_prot  (m_axi.ar_prot),
        .ar_qos   (m_axi.ar_qos),
        .ar_region(m_axi.ar_region),
        .ar_valid (m_axi.ar_valid),
        .ar_ready (m_axi.ar_ready),
        .r_id     (m_axi.r_id),
        .r_data   (m_axi.r_data),
        .r_resp   (m_axi.r_resp),
        .r_last   (m_axi.r_last),
        .r_valid  (m_axi.r_valid),
        .r_ready  (m_axi.r_ready)
    );

    dnb_axis_chk #(
        .DATA_BITS (DW),
        .DEST_BITS (DESTW),
        .USER_BITS (USERW),
        .CHECK_KEEP(1'b0),
        .NAME      (d == 0 ? "A.s_axis" : "B.s_axis")
    ) u_chk_s_axis (
        .clk_i  (aclk),
        .rst_ni (chk_rst_n),
        .t_data (s_axis.t_data),
        .t_keep (s_axis.t_keep),
        .t_last (s_axis.t_last),
        .t_dest (s_axis.t_dest),
        .t_user (s_axis.t_user),
        .t_valid(s_axis.t_valid),
        .t_ready(s_axis.t_ready)
    );

    dnb_axis_chk #(
        .DATA_BITS (DW),
        .DEST_BITS (DESTW),
        .USER_BITS (USERW),
        .CHECK_KEEP(1'b1),
        .ABORT_OK  (1'b1),
        .NAME      (d == 0 ? "A.m_axis" : "B.m_axis")
    ) u_chk_m_axis (
        .clk_i  (aclk),
        .rst_ni (chk_rst_n),
        .t_data (m_axis.t_data),
        .t_keep (m_axis.t_keep),
        .t_last (m_axis.t_last),
        .t_dest (m_axis.t_dest),
        .t_user (m_axis.t_user),
        .t_valid(m_axis.t_valid),
        .t_ready(m_axis.t_ready)
    );

    // Probes of the die's internal state for the covergroups and the FDI latency.
    assign probe.ltsm_state = u_dut.csr.ltsm_state;
    assign probe.lsm_state = u_dut.csr.lsm_state;
    assign probe.fmt = u_dut.csr.adp_fmt;
    assign probe.link_up = u_dut.fdi.link_up;
    assign probe.replay = u_dut.csr.adp_cnt[dnb_pkg::CNT_REPLAY];
    assign probe.crc_err = u_dut.csr.adp_cnt[dnb_pkg::CNT_CRC_ERR];
    assign probe.rate = u_dut.csr.ltsm_rate;
    assign probe.half_width = u_dut.csr.ltsm_half_width;
    assign probe.reversed = |u_dut.csr.ltsm_reversed;
    assign probe.lanes_failed = 8'($countones(u_dut.csr.ltsm_lane_fail));
    for (genvar c = 0; c < 3; c++) begin : g_credit
      assign probe.credits[c] = 12'(u_dut.u_prot_tx.u_gate.avail[c]);
    end
    assign probe.credit_pool = 12'(CFG.CREDIT_SLOTS);
    assign probe.retry_depth = 8'(CFG.RETRY_DEPTH);
    assign probe.irq = irq[d];
    assign probe.retry_used = u_dut.csr.adp_retry_used;
    assign probe.train_held = u_dut.u_ltsm.head_hold;
    assign probe.fe_rate = fe_rate[d];
    assign probe.pll_lock = fe_pll_lock[d];
    assign probe.fdi_tx_beat = u_dut.fdi.tx_valid[dnb_pkg::CL_STR] &&
        u_dut.fdi.tx_ready[dnb_pkg::CL_STR] && !u_dut.fdi.tx_hdr[dnb_pkg::CL_STR];
    // rx_hdr marks header slots among rx_slot[0 .. rx_count-1] only; the bits above are not
    // defined (interfaces section, FDI receive), so they are masked off.
    logic [FLIT_SLOTS-1:0] rx_str_hdr;  // header marks of the stream slots delivered
    assign rx_str_hdr = u_dut.fdi.rx_hdr[dnb_pkg::CL_STR] &
        ~({FLIT_SLOTS{1'b1}} << u_dut.fdi.rx_count[dnb_pkg::CL_STR]);
    assign probe.fdi_rx_slots = 5'(u_dut.fdi.rx_count[dnb_pkg::CL_STR]) - 5'($countones(
        rx_str_hdr
    ));

    // Flit monitors on the die's RDI, transmit and receive (for the flit counters' checks and
    // the flit kinds a throughput measurement reports).
    logic rdi_tx_xfer;  // a chunk handshake on the RDI transmit side
    logic lsm_active;
    longint unsigned rdi_tx_bad;  // unused: the transmit side checks no CRC
    longint unsigned rdi_rx_data;  // unused: kinds of the flits received good
    longint unsigned rdi_rx_ctrl;
    longint unsigned rdi_rx_ctrl_ack;
    assign rdi_tx_xfer = u_dut.rdi.tx_valid && u_dut.rdi.tx_ready;
    assign lsm_active = (u_dut.csr.lsm_state == dnb_pkg::LS_ACTIVE);
    assign probe.rdi_tx_chunk = rdi_tx_xfer;
    dnb_e2e_flit_mon #(
        .RDI_BYTES(dnb_cfg_pkg::rdi_bytes(CFG)),
        .RAW_BYTES((CFG.FDI_BYTES == 256) ? 256 : 68),
        .RX       (1'b0),
        .DIE      (d)
    ) u_flit_mon_tx (
        .clk_i      (lclk),
        .valid_i    (rdi_tx_xfer),
        .data_i     (u_dut.rdi.tx_data),
        .active_i   (lsm_active),
        .seq_reset_i(!u_dut.fdi.link_up),
        .fmt_i      (u_dut.csr.adp_fmt),
        .flits_o    (probe.flit_tx),
        .bad_o      (rdi_tx_bad),
        .data_o     (probe.flit_tx_data),
        .ctrl_o     (probe.flit_tx_ctrl),
        .ctrl_ack_o (probe.flit_tx_ctrl_ack)
    );
    dnb_e2e_flit_mon #(
        .RDI_BYTES(dnb_cfg_pkg::rdi_bytes(CFG)),
        .RAW_BYTES((CFG.FDI_BYTES == 256) ? 256 : 68),
        .RX       (1'b1),
        .DIE      (d)
    ) u_flit_mon_rx (
        .clk_i      (lclk),
        .valid_i    (u_dut.rdi.rx_valid),
        .data_i     (u_dut.rdi.rx_data),
        .active_i   (lsm_active),
        .seq_reset_i(!u_dut.fdi.link_up),
        .fmt_i      (u_dut.csr.adp_fmt),
        .flits_o    (probe.flit_rx),
        .bad_o      (probe.flit_rx_bad),
        .data_o     (rdi_rx_data),
        .ctrl_o     (rdi_rx_ctrl),
        .ctrl_ack_o (rdi_rx_ctrl_ack)
    );

    // RDI receive rewrite (dnb_e2e_rdi_rewrite): when a test asks for it, one chunk forced
    // onto the die's RDI receive data with the rewritten flit, from the falling edge before
    // the rising edge that takes it to the next falling edge.
    logic                                     rdi_rw_force;
    logic [8*dnb_cfg_pkg::rdi_bytes(CFG)-1:0] rdi_rw_data;
    dnb_e2e_rdi_rewrite #(
        .RDI_BYTES(dnb_cfg_pkg::rdi_bytes(CFG)),
        .DIE      (d)
    ) u_rdi_rewrite (
        .clk_i     (lclk),
        .rx_valid_i(u_dut.rdi.rx_valid),
        .rx_data_i (u_dut.rdi.rx_data),
        .active_i  (lsm_active),
        .fmt_i     (u_dut.csr.adp_fmt),
        .force_o   (rdi_rw_force),
        .data_o    (rdi_rw_data)
    );
    always @(rdi_rw_force) begin
      if (rdi_rw_force) force u_dut.rdi.rx_data = rdi_rw_data;
      else release u_dut.rdi.rx_data;
    end

    // RDI receive corruption (dnb_e2e_rdi_corrupt): when a test asks for it, one bit of a
    // chosen flit flipped on the die's RDI receive data, forced the same way. A test uses
    // either this or the rewrite above, never both at once (each releases the data).
    logic                                     rdi_cr_force;
    logic [8*dnb_cfg_pkg::rdi_bytes(CFG)-1:0] rdi_cr_data;
    dnb_e2e_rdi_corrupt #(
        .RDI_BYTES(dnb_cfg_pkg::rdi_bytes(CFG)),
        .RAW_BYTES((CFG.FDI_BYTES == 256) ? 256 : 68),
        .DIE      (d)
    ) u_rdi_corrupt (
        .clk_i     (lclk),
        .rx_valid_i(u_dut.rdi.rx_valid),
        .rx_data_i (u_dut.rdi.rx_data),
        .active_i  (lsm_active),
        .fmt_i     (u_dut.csr.adp_fmt),
        .force_o   (rdi_cr_force),
        .data_o    (rdi_cr_data)
    );
    always @(rdi_cr_force) begin
      if (rdi_cr_force) force u_dut.rdi.rx_data = rdi_cr_data;
      else release u_dut.rdi.rx_data;
    end
  end

  // Retry corner cases of both dies, from the flit monitors' logs alone.
  longint unsigned mon_nak_in_replay[2];
  longint unsigned mon_ack_corrupt[2];
  longint unsigned mon_replays[2];
  longint unsigned mon_naks_rx[2];
  longint unsigned mon_corrupt[2];
  longint unsigned mon_unpaired[2];
  longint unsigned mon_ack_sent[2];
  int unsigned mon_unacked[2];
  dnb_e2e_retry_mon u_retry_mon (
      .clk_i           (lclk),
      .naks_in_replay_o(mon_nak_in_replay),
      .ack_corrupt_o   (mon_ack_corrupt),
      .replays_o       (mon_replays),
      .naks_rx_o       (mon_naks_rx),
      .corrupt_o       (mon_corrupt),
      .unpaired_o      (mon_unpaired),
      .ack_sent_o      (mon_ack_sent),
      .unacked_o       (mon_unacked)
  );
  assign g_die[0].probe.mon_nak_in_replay = mon_nak_in_replay[0];
  assign g_die[1].probe.mon_nak_in_replay = mon_nak_in_replay[1];
  assign g_die[0].probe.mon_ack_corrupt = mon_ack_corrupt[0];
  assign g_die[1].probe.mon_ack_corrupt = mon_ack_corrupt[1];
  assign g_die[0].probe.mon_replays = mon_replays[0];
  assign g_die[1].probe.mon_replays = mon_replays[1];
  assign g_die[0].probe.mon_naks_rx = mon_naks_rx[0];
  assign g_die[1].probe.mon_naks_rx = mon_naks_rx[1];
  assign g_die[0].probe.mon_corrupt = mon_corrupt[0];
  assign g_die[1].probe.mon_corrupt = mon_corrupt[1];
  assign g_die[0].probe.mon_unpaired = mon_unpaired[0];
  assign g_die[1].probe.mon_unpaired = mon_unpaired[1];
  assign g_die[0].probe.mon_ack_sent = mon_ack_sent[0];
  assign g_die[1].probe.mon_ack_sent = mon_ack_sent[1];
  assign g_die[0].probe.mon_unacked = mon_unacked[0];
  assign g_die[1].probe.mon_unacked = mon_unacked[1];

  // Front end and channel models between the dies.
  dnb_fe_pair #(
      .CFG(CFG)
  ) u_fe (
      .lclk_i           (lclk),
      .lrst_ni          (ctrl.rst_n),
      .sbclk_i          (sbclk),
      .sbrst_ni         (ctrl.rst_n),
      .a_tx_word_valid_i(fe_tx_word_valid[0]),
      .a_tx_lane_i      (fe_tx_lane[0]),
      .a_tx_vld_i       (fe_tx_vld[0]),
      .a_tx_trk_i       (fe_tx_trk[0]),
      .a_tx_en_i        (fe_tx_en[0]),
      .a_rx_word_valid_o(fe_rx_word_valid[0]),
      .a_rx_lane_o      (fe_rx_lane[0]),
      .a_rx_vld_o       (fe_rx_vld[0]),
      .a_rx_trk_o       (fe_rx_trk[0]),
      .a_rx_clk_lock_o  (fe_rx_clk_lock[0]),
      .a_rx_clk_trk_i   (fe_rx_clk_trk[0]),
      .a_rate_i         (fe_rate[0]),
      .a_pll_lock_o     (fe_pll_lock[0]),
      .a_tx_eq_i        (fe_tx_eq[0]),
      .a_rx_eq_i        (fe_rx_eq[0]),
      .a_sb_tx_word_i   (fe_sb_tx_word[0]),
      .a_sb_tx_valid_i  (fe_sb_tx_valid[0]),
      .a_sb_rx_word_o   (fe_sb_rx_word[0]),
      .a_sb_rx_valid_o  (fe_sb_rx_valid[0]),
      .b_tx_word_valid_i(fe_tx_word_valid[1]),
      .b_tx_lane_i      (fe_tx_lane[1]),
      .b_tx_vld_i       (fe_tx_vld[1]),
      .b_tx_trk_i       (fe_tx_trk[1]),
      .b_tx_en_i        (fe_tx_en[1]),
      .b_rx_word_valid_o(fe_rx_word_valid[1]),
      .b_rx_lane_o      (fe_rx_lane[1]),
      .b_rx_vld_o       (fe_rx_vld[1]),
      .b_rx_trk_o       (fe_rx_trk[1]),
      .b_rx_clk_lock_o  (fe_rx_clk_lock[1]),
      .b_rx_clk_trk_i   (fe_rx_clk_trk[1]),
      .b_rate_i         (fe_rate[1]),
      .b_pll_lock_o     (fe_pll_lock[1]),
      .b_tx_eq_i        (fe_tx_eq[1]),
      .b_rx_eq_i        (fe_rx_eq[1]),
      .b_sb_tx_word_i   (fe_sb_tx_word[1]),
      .b_sb_tx_valid_i  (fe_sb_tx_valid[1]),
      .b_sb_rx_word_o   (fe_sb_rx_word[1]),
      .b_sb_rx_valid_o  (fe_sb_rx_valid[1])
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(WATCHDOG_CYCLES),
      .NAME      ("top_e2e")
  ) u_watchdog (
      .clk_i (lclk),
      .done_i(ctrl.done)
  );

  // Assertions are on from reset: from the first moment at which every synchronized reset of
  // both dies holds, i.e. once the reset request (low from time 0, held for 100 link cycles by
  // the test) has been low for RESET_EDGES rising edges of each of the four clocks
  // (dnb_reset_sync: STAGES = 2 flops, so the synchronized reset is low at most STAGES + 1
  // edges after the request). Before that the synchronizers' outputs, like every flop of the
  // design, still hold their random power-up state (+verilator+rand+reset+2), and a checker
  // whose own reset input is one of them would check that random state.
  initial begin
    $assertoff;
    fork
      repeat (RESET_EDGES) @(posedge lclk);
      repeat (RESET_EDGES) @(posedge aclk);
      repeat (RESET_EDGES) @(posedge pclk);
      repeat (RESET_EDGES) @(posedge sbclk);
    join
    if (ctrl.rst_n !== 1'b0) begin
      dnb_dv_pkg::dnb_dv_report::abort("top_e2e", "the reset request rose before the assertions");
    end
    $asserton;
  end

  // The test -----------------------------------------------------------------------------------
  initial begin
    dnb_dv_pkg::dnb_dv_report rpt;
    env_t env;
    test_t test;
    env_t::sub_vif_t s_vifs[2];
    env_t::mgr_vif_t m_vifs[2];
    env_t::axis_vif_t s_axis_vifs[2];
    env_t::axis_vif_t m_axis_vifs[2];
    env_t::apb_vif_t apb_vifs[2];
    env_t::probe_t probes[2];
    dnb_fe_pkg::dnb_fe_lane_cfg ab_cfg;
    dnb_fe_pkg::dnb_fe_lane_cfg ba_cfg;
    dnb_fe_pkg::dnb_fe_pll_cfg pll_a_cfg;
    dnb_fe_pkg::dnb_fe_pll_cfg pll_b_cfg;
    dnb_fe_pkg::dnb_fe_sb_cfg sb_ab_cfg;
    dnb_fe_pkg::dnb_fe_sb_cfg sb_ba_cfg;
    string test_name;
    s_vifs[0] = g_die[0].s_axi;
    s_vifs[1] = g_die[1].s_axi;
    m_vifs[0] = g_die[0].m_axi;
    m_vifs[1] = g_die[1].m_axi;
    s_axis_vifs[0] = g_die[0].s_axis;
    s_axis_vifs[1] = g_die[1].s_axis;
    m_axis_vifs[0] = g_die[0].m_axis;
    m_axis_vifs[1] = g_die[1].m_axis;
    apb_vifs[0] = g_die[0].apb;
    apb_vifs[1] = g_die[1].apb;
    probes[0] = g_die[0].probe;
    probes[1] = g_die[1].probe;
    rpt = new({"top_e2e ", CONFIG});
    env = new(rpt, s_vifs, m_vifs, s_axis_vifs, m_axis_vifs, apb_vifs, probes, CFG.MAX_RATE);
    if (!$value$plusargs("test=%s", test_name)) test_name = "writes";
    test = factory_t::create(test_name);
    if (test == null) begin
      dnb_dv_pkg::dnb_dv_report::abort("top_e2e", {"unknown test ", test_name});
    end
    test.setup(env, ctrl, rpt, CONFIG, test_name, CFG);
    rpt.info($sformatf(
             "clocks: link %0d ps, AXI %0d ps, APB %0d ps, sideband %0d ps",
             lclk_ps,
             aclk_ps,
             pclk_ps,
             sbclk_ps
             ));
    // Channel configurations (defaults: 6-cycle channel, no faults), kept by the test so that
    // a scenario can inject faults.
    ab_cfg = new();
    ba_cfg = new();
    pll_a_cfg = new();
    pll_b_cfg = new();
    sb_ab_cfg = new();
    sb_ba_cfg = new();
    u_fe.set_cfg(ab_cfg, ba_cfg, pll_a_cfg, pll_b_cfg, sb_ab_cfg, sb_ba_cfg);
    test.lane_cfg[0] = ab_cfg;
    test.lane_cfg[1] = ba_cfg;
    test.pll_cfg[0]  = pll_a_cfg;
    test.pll_cfg[1]  = pll_b_cfg;
    test.sb_cfg[0]   = sb_ab_cfg;
    test.sb_cfg[1]   = sb_ba_cfg;
    test.run();
    rpt.summary();
    dnb_dv_pkg::dnb_dv_report::final_report("top_e2e");
    $finish;
  end
endmodule
