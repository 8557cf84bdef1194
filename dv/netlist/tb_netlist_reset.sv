// tb_netlist_reset: the synthesized RF-control netlist of dnb_d2d_top (renamed
// dnb_d2d_top_netlist by make netlist-test) started from X in Icarus, with the platform's
// standard-cell models: every flop, latch and macro word starts unknown. All inputs are held
// at known values (0, the PLL and clock locks low), the four resets asserted together for 16
// cycles of the 100 MHz clocks (the integration section asks for at least 8), then released.
// From the first link-clock cycle after the release every control output of the top level
// (the valids, readies, enables, rates, equalization, interrupt and APB response outputs of
// the integration section's port table) must be 0 or 1 at every falling lclk edge for
// CHECK_CYCLES cycles, and each LAST flag (payload, qualified by its valid) whenever its valid
// is 1; an unknown bit fails the test.
`timescale 1ns / 1ps
module tb_netlist_reset;
  localparam int unsigned CHECK_CYCLES = 2000;
  localparam int unsigned M = 1;  // RF-control: one module of 16 lanes, 8-bit lane words
  localparam int unsigned PL = 18;
  localparam int unsigned W = 8;
  localparam int unsigned IDW = 8;
  localparam int unsigned MIDW = 3;
  localparam int unsigned AW = 48;
  localparam int unsigned DW = 256;
  localparam int unsigned DESTW = 8;
  localparam int unsigned USERW = 8;

  logic lclk = 1'b0;
  logic aclk = 1'b0;
  logic pclk = 1'b0;
  logic sbclk = 1'b0;
  logic rst_n = 1'b0;

  always #1.0 lclk = ~lclk;
  always #1.0 aclk = ~aclk;
  always #5.0 pclk = ~pclk;
  always #5.0 sbclk = ~sbclk;

  // Control outputs.
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rvalid;
  // Payload flags, checked while their valid is high.
  wire s_axi_rlast;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axis_tready;
  wire m_axis_tvalid;
  wire m_axis_tlast;
  wire pready;
  wire pslverr;
  wire irq_o;
  wire fe_tx_word_valid_o;
  wire [M-1:0] fe_tx_en_o;
  wire [M-1:0] fe_rx_clk_trk_o;
  wire [1:0] fe_rate_o;
  wire [M*4-1:0] fe_tx_eq_o;
  wire [M*4-1:0] fe_rx_eq_o;
  wire fe_sb_tx_valid_o;

  // The control outputs as one vector, and their names for the failure message.
  localparam int unsigned NCTRL = 17 + 2 * M + 2 + 8 * M;
  wire [NCTRL-1:0] ctrl_outs = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axis_tready,
    m_axis_tvalid,
    pready,
    pslverr,
    irq_o,
    fe_tx_word_valid_o,
    fe_sb_tx_valid_o,
    fe_tx_en_o,
    fe_rx_clk_trk_o,
    fe_rate_o,
    fe_tx_eq_o,
    fe_rx_eq_o
  };

  dnb_d2d_top_netlist u_dut (
      .lclk_i            (lclk),
      .lrst_ni           (rst_n),
      .aclk_i            (aclk),
      .arst_ni           (rst_n),
      .pclk_i            (pclk),
      .prst_ni           (rst_n),
      .sbclk_i           (sbclk),
      .sbrst_ni          (rst_n),
      .s_axi_awid        ('0),
      .s_axi_awaddr      ('0),
      .s_axi_awlen       ('0),
      .s_axi_awsize      ('0),
      .s_axi_awburst     ('0),
      .s_axi_awlock      (1'b0),
      .s_axi_awcache     ('0),
      .s_axi_awprot      ('0),
      .s_axi_awqos       ('0),
      .s_axi_awregion    ('0),
      .s_axi_awvalid     (1'b0),
      .s_axi_awready     (s_axi_awready),
      .s_axi_wdata       ('0),
      .s_axi_wstrb       ('0),
      .s_axi_wlast       (1'b0),
      .s_axi_wvalid      (1'b0),
      .s_axi_wready      (s_axi_wready),
      .s_axi_bid         (),
      .s_axi_bresp       (),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (1'b1),
      .s_axi_arid        ('0),
      .s_axi_araddr      ('0),
      .s_axi_arlen       ('0),
      .s_axi_arsize      ('0),
      .s_axi_arburst     ('0),
      .s_axi_arlock      (1'b0),
      .s_axi_arcache     ('0),
      .s_axi_arprot      ('0),
      .s_axi_arqos       ('0),
      .s_axi_arregion    ('0),
      .s_axi_arvalid     (1'b0),
      .s_axi_arready     (s_axi_arready),
      .s_axi_rid         (),
      .s_axi_rdata       (),
      .s_axi_rresp       (),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (1'b1),
      .m_axi_awid        (),
      .m_axi_awaddr      (),
      .m_axi_awlen       (),
      .m_axi_awsize      (),
      .m_axi_awburst     (),
      .m_axi_awlock      (),
      .m_axi_awcache     (),
      .m_axi_awprot      (),
      .m_axi_awqos       (),
      .m_axi_awregion    (),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (1'b1),
      .m_axi_wdata       (),
      .m_axi_wstrb       (),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (1'b1),
      .m_axi_bid         ('0),
      .m_axi_bresp       ('0),
      .m_axi_bvalid      (1'b0),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (),
      .m_axi_araddr      (),
      .m_axi_arlen       (),
      .m_axi_arsize      (),
      .m_axi_arburst     (),
      .m_axi_arlock      (),
      .m_axi_arcache     (),
      .m_axi_arprot      (),
      .m_axi_arqos       (),
      .m_axi_arregion    (),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (1'b1),
      .m_axi_rid         ('0),
      .m_axi_rdata       ('0),
      .m_axi_rresp       ('0),
      .m_axi_rlast       (1'b0),
      .m_axi_rvalid      (1'b0),
      .m_axi_rready      (m_axi_rready),
      .s_axis_tdata      ('0),
      .s_axis_tkeep      ('0),
      .s_axis_tlast      (1'b0),
      .s_axis_tdest      ('0),
      .s_axis_tuser      ('0),
      .s_axis_tvalid     (1'b0),
      .s_axis_tready     (s_axis_tready),
      .m_axis_tdata      (),
      .m_axis_tkeep      (),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tdest      (),
      .m_axis_tuser      (),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (1'b1),
      .paddr             ('0),
      .psel              (1'b0),
      .penable           (1'b0),
      .pwrite            (1'b0),
      .pwdata            ('0),
      .pstrb             ('0),
      .pprot             ('0),
      .prdata            (),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq_o             (irq_o),
      .fe_tx_word_valid_o(fe_tx_word_valid_o),
      .fe_tx_lane_o      (),
      .fe_tx_vld_o       (),
      .fe_tx_trk_o       (),
      .fe_tx_en_o        (fe_tx_en_o),
      .fe_rx_word_valid_i('0),
      .fe_rx_lane_i      ('0),
      .fe_rx_vld_i       ('0),
      .fe_rx_trk_i       ('0),
      .fe_rx_clk_lock_i  ('0),
      .fe_rx_clk_trk_o   (fe_rx_clk_trk_o),
      .fe_rate_o         (fe_rate_o),
      .fe_pll_lock_i     (1'b0),
      .fe_tx_eq_o        (fe_tx_eq_o),
      .fe_rx_eq_o        (fe_rx_eq_o),
      .fe_sb_tx_word_o   (),
      .fe_sb_tx_valid_o  (fe_sb_tx_valid_o),
      .fe_sb_rx_word_i   ('0),
      .fe_sb_rx_valid_i  (1'b0)
  );

  initial begin
    int unsigned unknown;
    repeat (16) @(posedge pclk);
    @(negedge lclk);
    if (ctrl_outs !== ctrl_outs) begin
      $display("NOTE: control outputs in reset: %b", ctrl_outs);
    end
    rst_n   = 1'b1;
    unknown = 0;
    for (int unsigned c = 0; c < CHECK_CYCLES; c++) begin
      @(negedge lclk);
      for (int unsigned b = 0; b < NCTRL; b++) begin
        if (ctrl_outs[b] !== 1'b0 && ctrl_outs[b] !== 1'b1) begin
          if (unknown < 10)
            $display("ERROR: control output bit %0d unknown %0d cycles after reset", b, c);
          unknown++;
        end
      end
      if ((s_axi_rvalid === 1'b1 && s_axi_rlast !== 1'b0 && s_axi_rlast !== 1'b1) ||
          (m_axi_wvalid === 1'b1 && m_axi_wlast !== 1'b0 && m_axi_wlast !== 1'b1) ||
          (m_axis_tvalid === 1'b1 && m_axis_tlast !== 1'b0 && m_axis_tlast !== 1'b1)) begin
        if (unknown < 10) $display("ERROR: a LAST flag unknown with its valid high, cycle %0d", c);
        unknown++;
      end
    end
    if (unknown == 0) begin
      $display("netlist reset: %0d control output bits known for %0d link cycles after reset",
               NCTRL, CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("netlist reset: %0d unknown control output samples", unknown);
      $display("TEST FAILED");
    end
    $finish;
  end
endmodule
