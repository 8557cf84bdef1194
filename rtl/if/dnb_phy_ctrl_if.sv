// dnb_phy_ctrl_if: control of the logical PHY by the link training state machine (LTSM), and
// the PHY's training results, in the link clock domain. All controls are levels held by the LTSM
// except the *_start pulses. Lane masks are per module, indexed by link lane (the receiver's
// physical lane order, after the transmitter's reversal).
//  - tx_mode/tx_pat: what the transmitter sends (phy_tx_mode_e, phy_pat_e).
//  - rx_pat + cmp_start: the receiver clears its per-lane compare counters (and, for PAT_LFSR,
//    resets its compare LFSRs) and compares every received word against rx_pat until rx_pat
//    changes; cmp_words counts the compared words, cmp_err_mask marks lanes whose error count
//    exceeds pattern_err_max, rev_detect/rev_err_mask give the reversal verdict of PAT_LANE_ID.
//  - deskew_start: the receiver discards words until the deskew marker, then aligns all lanes of
//    all modules on it; deskew_done or deskew_fail answers.
//  - reverse, fail_mask, tx_fail_mask, half_width, half_upper, rate: the lane map (half_upper:
//    at half width the upper half of the logical lanes is active) and cadence used for
//    data. fail_mask is the receive direction's mask (the lanes this die's receiver found
//    failed), tx_fail_mask the transmit direction's (the lanes the partner's receiver
//    reported), so both ends of each direction skip the same lanes.
//  - tx_vld_spare, rx_vld_spare: valid repair per module (the valid lane moved to link lane
//    PHY_LANES-1 in the transmit or receive direction).
//  - lfsr_reset: one-cycle pulse on entry to LINKINIT that resets every scrambler to its seed.
//  - narrow: log2 of this die's lane word width over the partner's narrower one (0: not
//    narrower; 1: 8 bits against 16, or 16 against 32; 2: 8 against 32); the receiver takes the
//    deskew marker per byte and packs data bytes into words (logical PHY section, mixed lane
//    word widths). Held from the MB_PARAM exit until RESET.
//  - pll_lock, clk_lock: the LTSM's synchronized fe.pll_lock and fe.rx_clk_lock (one copy).
//  - pm_entry: L1/L2 entry exchange after the partner's request, not done (with tx_mode): the
//    partner's forwarded clocks may stop at any time; the health monitor holds their loss.
//  - link_modules: the modules the link uses, minus one: modules 0 .. link_modules, the ones
//    both dies have (NUM_MODULES - 1 until the MB_PARAM exit and with a partner of as many or
//    more modules); the others take no part, and chunks are sent on the link modules in turn.
interface dnb_phy_ctrl_if #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);

  // LTSM to PHY.
  dnb_pkg::phy_tx_mode_e                 tx_mode;
  dnb_pkg::phy_pat_e                     tx_pat;
  dnb_pkg::phy_pat_e                     rx_pat;
  logic                                  cmp_start;
  logic                                  deskew_start;
  logic                  [M-1:0]         reverse;
  logic                  [M-1:0][PL-1:0] fail_mask;
  logic                  [M-1:0][PL-1:0] tx_fail_mask;
  logic                                  half_width;
  logic                  [M-1:0]         half_upper;
  logic                  [M-1:0]         tx_vld_spare;  // valid copy on link lane PL-1 (TX)
  logic                  [M-1:0]         rx_vld_spare;  // valid read from link lane PL-1 (RX)
  logic                  [  1:0]         rate;
  logic                                  lfsr_reset;
  logic                  [  1:0]         narrow;
  logic                  [  1:0]         link_modules;
  logic                                  pll_lock;  // synchronized fe.pll_lock
  logic                  [M-1:0]         clk_lock;  // synchronized fe.rx_clk_lock
  logic                                  pm_entry;  // L1/L2 entry exchange, partner asked
  // PHY to LTSM.
  logic                  [ 15:0]         cmp_words;
  logic                  [M-1:0][PL-1:0] cmp_err_mask;
  logic                  [M-1:0]         vld_ok;  // valid lane matched PAT_VALID / PAT_LFSR framing
  logic                  [M-1:0]         rev_detect;
  logic                  [M-1:0][PL-1:0] rev_err_mask;  // lanes matching neither order
  logic                                  deskew_done;
  logic                                  deskew_fail;

  modport ltsm(
      output tx_mode, tx_pat, rx_pat, cmp_start, deskew_start, reverse, fail_mask, tx_fail_mask,
      output half_width, half_upper, tx_vld_spare, rx_vld_spare, rate, lfsr_reset, narrow,
      output link_modules, pll_lock, clk_lock, pm_entry,
      input cmp_words, cmp_err_mask, vld_ok, rev_detect, rev_err_mask, deskew_done, deskew_fail
  );
  modport phy(
      input tx_mode, tx_pat, rx_pat, cmp_start, deskew_start, reverse, fail_mask, tx_fail_mask,
      input half_width, half_upper, tx_vld_spare, rx_vld_spare, rate, lfsr_reset, narrow,
      input link_modules, pll_lock, clk_lock, pm_entry,
      output cmp_words, cmp_err_mask, vld_ok, rev_detect, rev_err_mask, deskew_done, deskew_fail
  );
endinterface
