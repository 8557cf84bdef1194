// dnb_fe_if: the front end's parallel lane interface (mainband in the link clock domain,
// sideband words in the sideband clock domain). Used inside the block between the logical PHY,
// the LTSM and the sideband controller, and by the front-end device models; the top level has
// the same signals as flat ports.
//  - tx_word_valid marks the link cycles in which the front end takes one lane word per lane
//    (every cycle at MAX_RATE, every 2nd, 4th or 8th at the lower rates); words hold between.
//  - rx_word_valid[m] marks the cycles with a new received word of module m (per module, since
//    each module has its own forwarded clock). rx_clk_lock[m] is that clock's lock status.
//  - rx_clk_trk[m] (clock repair) asks the front end to take module m's forwarded clock from its
//    track lane; rx_clk_lock[m] then reports that clock's lock.
//  - rate is the rate index requested of the front end; pll_lock rises once the PLL has
//    locked at the requested rate (it falls on a rate change and rises after the relock delay).
//  - sb_*: 32-bit sideband words with valid, in sbclk, one packet word per valid cycle.
interface dnb_fe_if #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned W = CFG.LANE_WORD_BITS;

  // Mainband transmit.
  logic tx_word_valid;
  logic [M-1:0][PL-1:0][W-1:0] tx_lane;
  logic [M-1:0][W-1:0] tx_vld_lane;
  logic [M-1:0][W-1:0] tx_trk_lane;
  logic [M-1:0] tx_en;  // module's mainband drivers on
  // Mainband receive.
  logic [M-1:0] rx_word_valid;
  logic [M-1:0][PL-1:0][W-1:0] rx_lane;
  logic [M-1:0][W-1:0] rx_vld_lane;
  logic [M-1:0][W-1:0] rx_trk_lane;
  logic [M-1:0] rx_clk_lock;
  logic [M-1:0] rx_clk_trk;  // clock repair: take module m's clock from its track lane
  // Rate, PLL and equalization.
  logic [1:0] rate;
  logic pll_lock;
  logic [M-1:0][3:0] tx_eq;
  logic [M-1:0][3:0] rx_eq;
  // Sideband (sbclk domain).
  logic [31:0] sb_tx_word;
  logic sb_tx_valid;
  logic [31:0] sb_rx_word;
  logic sb_rx_valid;

  modport phy(
      output tx_word_valid, tx_lane, tx_vld_lane, tx_trk_lane, tx_en,
      input rx_word_valid, rx_lane, rx_vld_lane, rx_trk_lane, rx_clk_lock, pll_lock
  );
  modport ltsm(output rate, tx_eq, rx_eq, rx_clk_trk, input pll_lock, rx_clk_lock);
  modport sb(output sb_tx_word, sb_tx_valid, input sb_rx_word, sb_rx_valid);
  modport fe(
      input tx_word_valid, tx_lane, tx_vld_lane, tx_trk_lane, tx_en, rate, tx_eq, rx_eq, rx_clk_trk,
      input sb_tx_word, sb_tx_valid,
      output rx_word_valid, rx_lane, rx_vld_lane, rx_trk_lane, rx_clk_lock, pll_lock,
      output sb_rx_word, sb_rx_valid
  );
endinterface
