// Configuration of one direction of the mainband channel model (dnb_fe_lane_channel): the
// wiring, delays and faults between the transmitting die's front-end outputs and the receiving
// die's front-end inputs. The channel reads this object in every link clock cycle, so a test may
// change any field at any time (for example make a lane stick while the link is active).
//
// Lane indices: every per-lane field is indexed [module][link lane], where the link lane is the
// receiver's physical lane (0 .. PHY_LANES-1: data lanes, then spares), i.e. after the wiring
// (reversal and crossing) has been applied. Valid and track lanes have their own fields.
// Wiring, in this order: with reversed[m], TX physical lane p lands on RX lane PHY_LANES-1-p;
// then every crossed pair (a, b) of module m swaps RX lanes a and b.
// Delay: every word is delayed base_delay link cycles (6 nominal: the specification's channel
// between two dies); on top of that, RX lane k of module m lags skew[m][k] lane words (valid
// lane: vld_skew[m]) behind a lane with zero skew. Skew is in whole words, as the front-end
// interface presents it; it stays below SKEW_MAX.
// Faults, applied to the delayed word of the RX lane: stuck bits (stuck_mask[m][k] bits forced
// to stuck_val[m][k]; a whole lane stuck at zeros or ones is all bits stuck; the valid lane:
// vld_stuck_mask[m] and vld_stuck_val[m]), and
// random bit errors with probability ber per bit on the lanes marked in err_lane (data and spare
// lanes; the valid lane with err_vld). The forwarded clock of module m never locks with
// clk_fail[m]; otherwise it locks clk_lock_delay cycles after both dies' PLLs are locked at the
// same rate, and the receiver gets no words (rx_word_valid low) while it is not locked. When
// the receiving die takes module m's clock from the track lane (clock repair, rx_clk_trk[m]),
// trk_fail[m] is the fault of that clock instead. With clk_needs_tx_en the clock of module m
// (forwarded or track) is also lost while the transmitter has that module off (tx_en low,
// delayed like the lanes); without it (the default) only the lane words go to zero then.
// Lost words: while drop_cycles[m] is above zero the receiver of module m gets no word
// (rx_word_valid low, the clock stays locked); the words of those cycles are lost, not delayed.
// The channel counts drop_cycles[m] down by one per cycle and words_dropped[m] up per word lost.
class dnb_fe_lane_cfg;
  localparam int unsigned MAX_M = dnb_cfg_pkg::MAX_MODULES;
  localparam int unsigned MAX_PL = 72;  // widest PHY_LANES of any configuration (64 + 8)
  localparam int unsigned SKEW_MAX = 32;  // skew limit in words (history depth of the model)
  localparam int unsigned DELAY_MAX = 64;  // base delay limit in cycles

  typedef struct {
    int unsigned m;
    int unsigned a;
    int unsigned b;
  } cross_t;

  int unsigned        base_delay;
  int unsigned        skew            [MAX_M] [MAX_PL];
  int unsigned        vld_skew        [MAX_M];
  bit                 reversed        [MAX_M];
  cross_t             crossed         [    $];
  logic        [31:0] stuck_mask      [MAX_M] [MAX_PL];
  logic        [31:0] stuck_val       [MAX_M] [MAX_PL];
  logic        [31:0] vld_stuck_mask  [MAX_M];
  logic        [31:0] vld_stuck_val   [MAX_M];
  real                ber;
  bit                 err_lane        [MAX_M] [MAX_PL];
  bit                 err_vld         [MAX_M];
  bit                 clk_fail        [MAX_M];
  bit                 trk_fail        [MAX_M];
  int unsigned        clk_lock_delay;
  bit                 clk_needs_tx_en;
  int unsigned        drop_cycles     [MAX_M];
  int unsigned        words_dropped   [MAX_M];

  function new();
    base_delay = 6;
    clk_needs_tx_en = 1'b0;
    ber = 0.0;
    clk_lock_delay = 16;
    clear_faults();
    for (int m = 0; m < MAX_M; m++) begin
      reversed[m] = 1'b0;
      vld_skew[m] = 0;
      words_dropped[m] = 0;
      for (int p = 0; p < MAX_PL; p++) skew[m][p] = 0;
    end
  endfunction

  // Remove stuck lanes, bit errors, crossings, clock failures and lost words (keeps delay,
  // skew, reversal).
  function void clear_faults();
    crossed.delete();
    ber = 0.0;
    for (int m = 0; m < MAX_M; m++) begin
      err_vld[m] = 1'b0;
      drop_cycles[m] = 0;
      clk_fail[m] = 1'b0;
      trk_fail[m] = 1'b0;
      vld_stuck_mask[m] = '0;
      vld_stuck_val[m] = '0;
      for (int p = 0; p < MAX_PL; p++) begin
        stuck_mask[m][p] = '0;
        stuck_val[m][p]  = '0;
        err_lane[m][p]   = 1'b0;
      end
    end
  endfunction

  // Skew of one RX lane, in lane words.
  function void set_skew(int unsigned m, int unsigned k, int unsigned words);
    if (words >= SKEW_MAX) $fatal(1, "dnb_fe_lane_cfg: skew %0d >= %0d", words, SKEW_MAX);
    skew[m][k] = words;
  endfunction

  // Random skew of 0 .. max_words on every lane (data, spare and valid) of the first
  // num_modules modules with phy_lanes lanes each, drawn with $urandom.
  function void random_skew(int unsigned num_modules, int unsigned phy_lanes,
                            int unsigned max_words);
    if (max_words >= SKEW_MAX) $fatal(1, "dnb_fe_lane_cfg: skew %0d >= %0d", max_words, SKEW_MAX);
    for (int unsigned m = 0; m < num_modules; m++) begin
      vld_skew[m] = $urandom_range(max_words, 0);
      for (int unsigned p = 0; p < phy_lanes; p++) skew[m][p] = $urandom_range(max_words, 0);
    end
  endfunction

  // The largest skew in use, in words.
  function int unsigned max_skew(int unsigned num_modules, int unsigned phy_lanes);
    int unsigned s = 0;
    for (int unsigned m = 0; m < num_modules; m++) begin
      if (vld_skew[m] > s) s = vld_skew[m];
      for (int unsigned p = 0; p < phy_lanes; p++) if (skew[m][p] > s) s = skew[m][p];
    end
    return s;
  endfunction

  // RX lane k of module m sticks at all zeros (val 0) or all ones (val 1); on = 0 releases it.
  function void set_stuck(int unsigned m, int unsigned k, bit val, bit on = 1'b1);
    stuck_mask[m][k] = on ? '1 : '0;
    stuck_val[m][k]  = val ? '1 : '0;
  endfunction

  // The valid lane of module m sticks at all zeros (val 0) or all ones (val 1); on = 0
  // releases it.
  function void set_vld_stuck(int unsigned m, bit val, bit on = 1'b1);
    vld_stuck_mask[m] = on ? '1 : '0;
    vld_stuck_val[m]  = val ? '1 : '0;
  endfunction

  // Bit b of every word of RX lane k of module m sticks at val (a lane that fails while its
  // other bits, and so an all-ones word, still pass).
  function void set_stuck_bit(int unsigned m, int unsigned k, int unsigned b, bit val);
    stuck_mask[m][k][b] = 1'b1;
    stuck_val[m][k][b]  = val;
  endfunction

  // Swap RX lanes a and b of module m.
  function void cross_lanes(int unsigned m, int unsigned a, int unsigned b);
    cross_t c;
    c.m = m;
    c.a = a;
    c.b = b;
    crossed.push_back(c);
  endfunction

  // Bit errors with probability rate per bit on one RX lane (k >= 0) or on every data and spare
  // lane of module m (k < 0); rate 0 stops the errors (ber is shared by all marked lanes).
  function void set_errors(real rate, int unsigned m, int k = -1);
    ber = rate;
    for (int p = 0; p < MAX_PL; p++) begin
      if (k < 0 || p == k) err_lane[m][p] = (rate > 0.0);
    end
  endfunction
endclass
