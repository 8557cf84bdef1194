// Bench of the mixed-pair tests: clocks (link 500 MHz, sideband 100 MHz), die A (CFG_A) and
// die B (CFG_B) of tb_phy_die, whose configurations differ in lane word width or module
// count, back to back through the front-end device models (dnb_fe_pair with CFG_B, u_fe), and
// the environment object `env` (tb_phy_mixed_env), which the test module reaches as
// u_bench.env once env_ready is set. A cycle watchdog of MAX_CYCLES link cycles stops a hung
// test; the test sets done when it has finished.
module tb_phy_mixed_bench #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_A = dnb_cfg_pkg::DNB_CFG_RFCTL,
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_B = dnb_cfg_pkg::DNB_CFG_RFCTL,
    parameter string NAME = "phy_mixed",
    parameter int unsigned MAX_CYCLES = 300000,
    // Derived widths (not to be overridden)
    localparam int unsigned M = CFG_A.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG_A),
    localparam int unsigned W = CFG_A.LANE_WORD_BITS,
    localparam int unsigned MB = CFG_B.NUM_MODULES,
    localparam int unsigned WB = CFG_B.LANE_WORD_BITS
) ();
  tb_pair_if pif ();

  tb_phy_pair_pkg::tb_phy_mixed_env #(CFG_A, CFG_B)                env;
  bit                                                              env_ready;
  bit                                                              done;

  // Front-end wires of both dies.
  logic                                                            a_tx_word_valid;
  logic                                             [  M*PL*W-1:0] a_tx_lane;
  logic                                             [     M*W-1:0] a_tx_vld;
  logic                                             [     M*W-1:0] a_tx_trk;
  logic                                             [       M-1:0] a_tx_en;
  logic                                             [       M-1:0] a_rx_word_valid;
  logic                                             [  M*PL*W-1:0] a_rx_lane;
  logic                                             [     M*W-1:0] a_rx_vld;
  logic                                             [     M*W-1:0] a_rx_trk;
  logic                                             [       M-1:0] a_rx_clk_lock;
  logic                                             [         1:0] a_rate;
  logic                                                            a_pll_lock;
  logic                                             [       M-1:0] a_rx_clk_trk;
  logic                                             [     M*4-1:0] a_tx_eq;
  logic                                             [     M*4-1:0] a_rx_eq;
  logic                                             [        31:0] a_sb_tx_word;
  logic                                                            a_sb_tx_valid;
  logic                                             [        31:0] a_sb_rx_word;
  logic                                                            a_sb_rx_valid;
  logic                                                            b_tx_word_valid;
  logic                                             [MB*PL*WB-1:0] b_tx_lane;
  logic                                             [   MB*WB-1:0] b_tx_vld;
  logic                                             [   MB*WB-1:0] b_tx_trk;
  logic                                             [      MB-1:0] b_tx_en;
  logic                                             [      MB-1:0] b_rx_word_valid;
  logic                                             [MB*PL*WB-1:0] b_rx_lane;
  logic                                             [   MB*WB-1:0] b_rx_vld;
  logic                                             [   MB*WB-1:0] b_rx_trk;
  logic                                             [      MB-1:0] b_rx_clk_lock;
  logic                                             [         1:0] b_rate;
  logic                                                            b_pll_lock;
  logic                                             [      MB-1:0] b_rx_clk_trk;
  logic                                             [    MB*4-1:0] b_tx_eq;
  logic                                             [    MB*4-1:0] b_rx_eq;
  logic                                             [        31:0] b_sb_tx_word;
  logic                                                            b_sb_tx_valid;
  logic                                             [        31:0] b_sb_rx_word;
  logic                                                            b_sb_rx_valid;

  initial begin
    pif.lclk = 1'b0;
    forever #1000ps pif.lclk = ~pif.lclk;
  end

  initial begin
    pif.sbclk = 1'b0;
    #300ps;
    forever #5000ps pif.sbclk = ~pif.sbclk;
  end

  // Reset of each die: the common reset and the die's own.
  logic a_lrst_n;
  logic a_sbrst_n;
  logic b_lrst_n;
  logic b_sbrst_n;
  assign a_lrst_n  = pif.lrst_n && pif.die_rst_n[0] && pif.die_lrst_n[0];
  assign a_sbrst_n = pif.sbrst_n && pif.die_rst_n[0];
  assign b_lrst_n  = pif.lrst_n && pif.die_rst_n[1] && pif.die_lrst_n[1];
  assign b_sbrst_n = pif.sbrst_n && pif.die_rst_n[1];

  initial begin
    pif.lrst_n = 1'b0;
    pif.sbrst_n = 1'b0;
    pif.die_rst_n[0] = 1'b1;
    pif.die_rst_n[1] = 1'b1;
    pif.die_lrst_n[0] = 1'b1;
    pif.die_lrst_n[1] = 1'b1;
    env_ready = 1'b0;
    done = 1'b0;
    env = new(
        NAME,
        pif,
        u_die_a.rdi,
        u_die_b.rdi,
        u_die_a.csr,
        u_die_b.csr,
        u_die_a.fe,
        u_die_b.fe,
        u_die_a.train_rx,
        u_die_a.train_tx,
        u_die_b.train_rx,
        u_die_b.train_tx
    );
    u_fe.set_cfg(env.ch[0], env.ch[1], env.pll[0], env.pll[1], env.sbl[0], env.sbl[1]);
    env_ready = 1'b1;
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(MAX_CYCLES),
      .NAME      (NAME)
  ) u_watchdog (
      .clk_i (pif.lclk),
      .done_i(done)
  );

  tb_phy_die #(
      .CFG(CFG_A)
  ) u_die_a (
      .lclk_i            (pif.lclk),
      .lrst_ni           (a_lrst_n),
      .sbclk_i           (pif.sbclk),
      .sbrst_ni          (a_sbrst_n),
      .ctrl_i            (pif.ctrl[0]),
      .fe_tx_word_valid_o(a_tx_word_valid),
      .fe_tx_lane_o      (a_tx_lane),
      .fe_tx_vld_o       (a_tx_vld),
      .fe_tx_trk_o       (a_tx_trk),
      .fe_tx_en_o        (a_tx_en),
      .fe_rx_word_valid_i(a_rx_word_valid),
      .fe_rx_lane_i      (a_rx_lane),
      .fe_rx_vld_i       (a_rx_vld),
      .fe_rx_trk_i       (a_rx_trk),
      .fe_rx_clk_lock_i  (a_rx_clk_lock),
      .fe_rx_clk_trk_o   (a_rx_clk_trk),
      .fe_rate_o         (a_rate),
      .fe_pll_lock_i     (a_pll_lock),
      .fe_tx_eq_o        (a_tx_eq),
      .fe_rx_eq_o        (a_rx_eq),
      .fe_sb_tx_word_o   (a_sb_tx_word),
      .fe_sb_tx_valid_o  (a_sb_tx_valid),
      .fe_sb_rx_word_i   (a_sb_rx_word),
      .fe_sb_rx_valid_i  (a_sb_rx_valid)
  );

  tb_phy_die #(
      .CFG(CFG_B)
  ) u_die_b (
      .lclk_i            (pif.lclk),
      .lrst_ni           (b_lrst_n),
      .sbclk_i           (pif.sbclk),
      .sbrst_ni          (b_sbrst_n),
      .ctrl_i            (pif.ctrl[1]),
      .fe_tx_word_valid_o(b_tx_word_valid),
      .fe_tx_lane_o      (b_tx_lane),
      .fe_tx_vld_o       (b_tx_vld),
      .fe_tx_trk_o       (b_tx_trk),
      .fe_tx_en_o        (b_tx_en),
      .fe_rx_word_valid_i(b_rx_word_valid),
      .fe_rx_lane_i      (b_rx_lane),
      .fe_rx_vld_i       (b_rx_vld),
      .fe_rx_trk_i       (b_rx_trk),
      .fe_rx_clk_lock_i  (b_rx_clk_lock),
      .fe_rx_clk_trk_o   (b_rx_clk_trk),
      .fe_rate_o         (b_rate),
      .fe_pll_lock_i     (b_pll_lock),
      .fe_tx_eq_o        (b_tx_eq),
      .fe_rx_eq_o        (b_rx_eq),
      .fe_sb_tx_word_o   (b_sb_tx_word),
      .fe_sb_tx_valid_o  (b_sb_tx_valid),
      .fe_sb_rx_word_i   (b_sb_rx_word),
      .fe_sb_rx_valid_i  (b_sb_rx_valid)
  );

  dnb_fe_pair #(
      .CFG  (CFG_A),
      .CFG_B(CFG_B)
  ) u_fe (
      .lclk_i           (pif.lclk),
      .lrst_ni          (pif.lrst_n),
      .sbclk_i          (pif.sbclk),
      .sbrst_ni         (pif.sbrst_n),
      .a_tx_word_valid_i(a_tx_word_valid),
      .a_tx_lane_i      (a_tx_lane),
      .a_tx_vld_i       (a_tx_vld),
      .a_tx_trk_i       (a_tx_trk),
      .a_tx_en_i        (a_tx_en),
      .a_rx_word_valid_o(a_rx_word_valid),
      .a_rx_lane_o      (a_rx_lane),
      .a_rx_vld_o       (a_rx_vld),
      .a_rx_trk_o       (a_rx_trk),
      .a_rx_clk_lock_o  (a_rx_clk_lock),
      .a_rx_clk_trk_i   (a_rx_clk_trk),
      .a_rate_i         (a_rate),
      .a_pll_lock_o     (a_pll_lock),
      .a_tx_eq_i        (a_tx_eq),
      .a_rx_eq_i        (a_rx_eq),
      .a_sb_tx_word_i   (a_sb_tx_word),
      .a_sb_tx_valid_i  (a_sb_tx_valid),
      .a_sb_rx_word_o   (a_sb_rx_word),
      .a_sb_rx_valid_o  (a_sb_rx_valid),
      .b_tx_word_valid_i(b_tx_word_valid),
      .b_tx_lane_i      (b_tx_lane),
      .b_tx_vld_i       (b_tx_vld),
      .b_tx_trk_i       (b_tx_trk),
      .b_tx_en_i        (b_tx_en),
      .b_rx_word_valid_o(b_rx_word_valid),
      .b_rx_lane_o      (b_rx_lane),
      .b_rx_vld_o       (b_rx_vld),
      .b_rx_trk_o       (b_rx_trk),
      .b_rx_clk_lock_o  (b_rx_clk_lock),
      .b_rx_clk_trk_i   (b_rx_clk_trk),
      .b_rate_i         (b_rate),
      .b_pll_lock_o     (b_pll_lock),
      .b_tx_eq_i        (b_tx_eq),
      .b_rx_eq_i        (b_rx_eq),
      .b_sb_tx_word_i   (b_sb_tx_word),
      .b_sb_tx_valid_i  (b_sb_tx_valid),
      .b_sb_rx_word_o   (b_sb_rx_word),
      .b_sb_rx_valid_o  (b_sb_rx_valid)
  );
endmodule
