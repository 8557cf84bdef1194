// Front end and channel of two dies back to back (die A and die B), on the flat front-end
// ports of dnb_d2d_top (integration section of the specification): connect die A's fe_* ports
// to the a_* ports and die B's to the b_* ports. Lane vectors are module-major, lane p of module
// m at [(m*PHY_LANES + p)*W +: W].
// Inside: u_ab and u_ba (dnb_fe_lane_channel, mainband A to B and B to A, with each
// direction's forwarded clock lock), u_pll_a and u_pll_b (dnb_fe_pll, each die's PLL and
// relock delay), u_sb_ab and u_sb_ba (dnb_fe_sb_link, sideband link delay and faults).
// Configuration: the test creates the dnb_fe_pkg configuration objects and passes them with
// set_cfg() (or to each instance's own set_cfg()); without it every model runs its defaults
// (6-cycle channel, no skew or faults, 200-cycle relock, 4-cycle sideband delay).
// a_rx_clk_trk_i / b_rx_clk_trk_i take the die's fe_rx_clk_trk_o (clock repair: a module's
// receive clock from its track lane); left unconnected they are zero.
// Both dies share the link clock and the sideband clock of the test bench. Die B may have its
// own configuration (CFG_B: another module count or lane word width); the channels then join
// or cut lane words and connect the modules both dies have (dnb_fe_lane_channel).
// Latency: as the instances (mainband base delay, sideband delay); no handshakes.
module dnb_fe_pair #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    // Die B's configuration when it differs from die A's (CFG): another module count or lane
    // word width (MAX_RATE); the lanes per module must be the same
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_B = CFG,
    // Derived widths (not to be overridden); M, W, MW and MPW are die A's
    localparam int unsigned M = CFG.NUM_MODULES,
    localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG),
    localparam int unsigned W = CFG.LANE_WORD_BITS,
    localparam int unsigned MW = M * W,
    localparam int unsigned MPW = M * PL * W,
    localparam int unsigned MB = CFG_B.NUM_MODULES,
    localparam int unsigned WB = CFG_B.LANE_WORD_BITS,
    localparam int unsigned MWB = MB * WB,
    localparam int unsigned MPWB = MB * PL * WB
) (
    // Link clock and sideband clock with their resets (synchronous, active low)
    input  logic            lclk_i,
    input  logic            lrst_ni,
    input  logic            sbclk_i,
    input  logic            sbrst_ni,
    // Die A front-end ports
    input  logic            a_tx_word_valid_i,
    input  logic [ MPW-1:0] a_tx_lane_i,
    input  logic [  MW-1:0] a_tx_vld_i,
    input  logic [  MW-1:0] a_tx_trk_i,
    input  logic [   M-1:0] a_tx_en_i,
    output logic [   M-1:0] a_rx_word_valid_o,
    output logic [ MPW-1:0] a_rx_lane_o,
    output logic [  MW-1:0] a_rx_vld_o,
    output logic [  MW-1:0] a_rx_trk_o,
    output logic [   M-1:0] a_rx_clk_lock_o,
    // Clock repair: die A takes module m's receive clock from its track lane (unconnected: no)
    input  logic [   M-1:0] a_rx_clk_trk_i = '0,
    input  logic [     1:0] a_rate_i,
    output logic            a_pll_lock_o,
    input  logic [ M*4-1:0] a_tx_eq_i,
    input  logic [ M*4-1:0] a_rx_eq_i,
    input  logic [    31:0] a_sb_tx_word_i,
    input  logic            a_sb_tx_valid_i,
    output logic [    31:0] a_sb_rx_word_o,
    output logic            a_sb_rx_valid_o,
    // Die B front-end ports
    input  logic            b_tx_word_valid_i,
    input  logic [MPWB-1:0] b_tx_lane_i,
    input  logic [ MWB-1:0] b_tx_vld_i,
    input  logic [ MWB-1:0] b_tx_trk_i,
    input  logic [  MB-1:0] b_tx_en_i,
    output logic [  MB-1:0] b_rx_word_valid_o,
    output logic [MPWB-1:0] b_rx_lane_o,
    output logic [ MWB-1:0] b_rx_vld_o,
    output logic [ MWB-1:0] b_rx_trk_o,
    output logic [  MB-1:0] b_rx_clk_lock_o,
    // Clock repair: die B takes module m's receive clock from its track lane (unconnected: no)
    input  logic [  MB-1:0] b_rx_clk_trk_i = '0,
    input  logic [     1:0] b_rate_i,
    output logic            b_pll_lock_o,
    input  logic [MB*4-1:0] b_tx_eq_i,
    input  logic [MB*4-1:0] b_rx_eq_i,
    input  logic [    31:0] b_sb_tx_word_i,
    input  logic            b_sb_tx_valid_i,
    output logic [    31:0] b_sb_rx_word_o,
    output logic            b_sb_rx_valid_o
);
  if (dnb_cfg_pkg::phy_lanes(CFG_B) != PL) begin : g_lanes_err
    $error(
        "dnb_fe_pair: die B has %0d lanes per module, die A %0d", dnb_cfg_pkg::phy_lanes(CFG_B), PL
    );
  end

  function void set_cfg(dnb_fe_pkg::dnb_fe_lane_cfg ab, dnb_fe_pkg::dnb_fe_lane_cfg ba,
                        dnb_fe_pkg::dnb_fe_pll_cfg pll_a, dnb_fe_pkg::dnb_fe_pll_cfg pll_b,
                        dnb_fe_pkg::dnb_fe_sb_cfg sb_ab, dnb_fe_pkg::dnb_fe_sb_cfg sb_ba);
    u_ab.set_cfg(ab);
    u_ba.set_cfg(ba);
    u_pll_a.set_cfg(pll_a);
    u_pll_b.set_cfg(pll_b);
    u_sb_ab.set_cfg(sb_ab);
    u_sb_ba.set_cfg(sb_ba);
  endfunction

  dnb_fe_pll #(
      .NUM_MODULES(M)
  ) u_pll_a (
      .clk_i     (lclk_i),
      .rst_ni    (lrst_ni),
      .rate_i    (a_rate_i),
      .tx_eq_i   (a_tx_eq_i),
      .rx_eq_i   (a_rx_eq_i),
      .pll_lock_o(a_pll_lock_o)
  );

  dnb_fe_pll #(
      .NUM_MODULES(MB)
  ) u_pll_b (
      .clk_i     (lclk_i),
      .rst_ni    (lrst_ni),
      .rate_i    (b_rate_i),
      .tx_eq_i   (b_tx_eq_i),
      .rx_eq_i   (b_rx_eq_i),
      .pll_lock_o(b_pll_lock_o)
  );

  dnb_fe_lane_channel #(
      .NUM_MODULES (M),
      .PHY_LANES   (PL),
      .WORD_BITS   (W),
      .RX_MODULES  (MB),
      .RX_WORD_BITS(WB)
  ) u_ab (
      .clk_i          (lclk_i),
      .rst_ni         (lrst_ni),
      .tx_word_valid_i(a_tx_word_valid_i),
      .tx_lane_i      (a_tx_lane_i),
      .tx_vld_i       (a_tx_vld_i),
      .tx_trk_i       (a_tx_trk_i),
      .tx_en_i        (a_tx_en_i),
      .tx_rate_i      (a_rate_i),
      .tx_pll_lock_i  (a_pll_lock_o),
      .rx_rate_i      (b_rate_i),
      .rx_pll_lock_i  (b_pll_lock_o),
      .rx_clk_trk_i   (b_rx_clk_trk_i),
      .rx_word_valid_o(b_rx_word_valid_o),
      .rx_lane_o      (b_rx_lane_o),
      .rx_vld_o       (b_rx_vld_o),
      .rx_trk_o       (b_rx_trk_o),
      .rx_clk_lock_o  (b_rx_clk_lock_o)
  );

  dnb_fe_lane_channel #(
      .NUM_MODULES (MB),
      .PHY_LANES   (PL),
      .WORD_BITS   (WB),
      .RX_MODULES  (M),
      .RX_WORD_BITS(W)
  ) u_ba (
      .clk_i          (lclk_i),
      .rst_ni         (lrst_ni),
      .tx_word_valid_i(b_tx_word_valid_i),
      .tx_lane_i      (b_tx_lane_i),
      .tx_vld_i       (b_tx_vld_i),
      .tx_trk_i       (b_tx_trk_i),
      .tx_en_i        (b_tx_en_i),
      .tx_rate_i      (b_rate_i),
      .tx_pll_lock_i  (b_pll_lock_o),
      .rx_rate_i      (a_rate_i),
      .rx_pll_lock_i  (a_pll_lock_o),
      .rx_clk_trk_i   (a_rx_clk_trk_i),
      .rx_word_valid_o(a_rx_word_valid_o),
      .rx_lane_o      (a_rx_lane_o),
      .rx_vld_o       (a_rx_vld_o),
      .rx_trk_o       (a_rx_trk_o),
      .rx_clk_lock_o  (a_rx_clk_lock_o)
  );

  dnb_fe_sb_link u_sb_ab (
      .clk_i     (sbclk_i),
      .rst_ni    (sbrst_ni),
      .tx_word_i (a_sb_tx_word_i),
      .tx_valid_i(a_sb_tx_valid_i),
      .rx_word_o (b_sb_rx_word_o),
      .rx_valid_o(b_sb_rx_valid_o)
  );

  dnb_fe_sb_link u_sb_ba (
      .clk_i     (sbclk_i),
      .rst_ni    (sbrst_ni),
      .tx_word_i (b_sb_tx_word_i),
      .tx_valid_i(b_sb_tx_valid_i),
      .rx_word_o (a_sb_rx_word_o),
      .rx_valid_o(a_sb_rx_valid_o)
  );
endmodule
