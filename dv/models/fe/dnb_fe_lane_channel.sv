// Mainband channel device model, one direction: from the transmitting die's front-end outputs
// (flat, as the top level's fe_tx_* ports) to the receiving die's front-end inputs (fe_rx_*).
// Lane vectors are module-major: lane p of module m is [(m*PHY_LANES + p)*WORD_BITS +: WORD_BITS]
// on the transmit side (RX_WORD_BITS on the receive side).
// Function: in each cycle with tx_word_valid the transmitter's words (zero for a module with
// tx_en low) enter the channel; cfg.base_delay cycles later they reach the receiver, rewired
// (reversal, crossed lanes), skewed per lane in whole words, with stuck lanes and random bit
// errors applied (dnb_fe_lane_cfg), together with rx_word_valid[m]. The track lane is delayed
// only. rx_clk_lock[m] models the forwarded clock: high cfg.clk_lock_delay cycles after both
// PLLs are locked at the same rate, low at once when either unlocks, the rates differ or
// cfg.clk_fail[m], or, with cfg.clk_needs_tx_en, while the transmitting module is off (tx_en
// low, delayed with the lanes: a transmitter that is off forwards no clock); no words are
// delivered to a module whose clock is not locked. Clock repair:
// with rx_clk_trk[m] (from the receiving die) the module's clock is taken from its track lane
// instead, which fails only with cfg.trk_fail[m]; a change of rx_clk_trk[m] restarts the lock
// (low, then high cfg.clk_lock_delay cycles later). Unconnected, rx_clk_trk is all zeros.
// Sides of different widths (RX_WORD_BITS other than WORD_BITS: dies of different MAX_RATE) or
// module counts (RX_MODULES other than NUM_MODULES): each lane is a bit stream, bit j of a word
// sent j-th; the receiving front end cuts it into RX_WORD_BITS words, starting at the first bit
// after its forwarded clock locked, and delivers at most one word per RX_WORD_BITS / (4 << rate)
// cycles (the receiver's cadence; the line carries 4 << rate bits per lane per cycle on both
// sides). Module m exists on the link only if both sides have it; a receiving module without a
// transmitting partner never locks. Skew, stuck bits and errors apply to the received words.
// Latency: a word on the tx inputs in cycle t is on the rx outputs in cycle t + base_delay (plus
// its lane's skew in words; sides of different widths add the time to gather a received word).
// No handshake; the receiver takes each word with rx_word_valid.
// Configuration: set_cfg(c) before or during the run (else a default object: 6 cycles, no
// skew, no faults); change base_delay only while the transmitter sends no words.
// Lost words: while cfg.drop_cycles[m] is above zero (counted down here, one per cycle) module m
// delivers no word (rx_word_valid low, its outputs held, its clock still locked); each word cut
// in such a cycle is lost and counted in cfg.words_dropped[m].
// Counters readable by the test: words_delivered[m] (lost words included),
// bit_errors_injected.
module dnb_fe_lane_channel #(
    parameter int unsigned NUM_MODULES  = 1,
    parameter int unsigned PHY_LANES    = 18,
    parameter int unsigned WORD_BITS    = 8,
    // Receiving side, when it differs from the transmitting side
    parameter int unsigned RX_MODULES   = NUM_MODULES,
    parameter int unsigned RX_WORD_BITS = WORD_BITS
) (
    // Link clock and reset of the test bench (synchronous, active low)
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Transmitting die: mainband outputs, rate and PLL lock
    input  logic                                         tx_word_valid_i,
    input  logic [  NUM_MODULES*PHY_LANES*WORD_BITS-1:0] tx_lane_i,
    input  logic [            NUM_MODULES*WORD_BITS-1:0] tx_vld_i,
    input  logic [            NUM_MODULES*WORD_BITS-1:0] tx_trk_i,
    input  logic [                      NUM_MODULES-1:0] tx_en_i,
    input  logic [                                  1:0] tx_rate_i,
    input  logic                                         tx_pll_lock_i,
    // Receiving die: its rate and PLL lock, and its mainband inputs
    input  logic [                                  1:0] rx_rate_i,
    input  logic                                         rx_pll_lock_i,
    input  logic [                       RX_MODULES-1:0] rx_clk_trk_i = '0,
    output logic [                       RX_MODULES-1:0] rx_word_valid_o,
    output logic [RX_MODULES*PHY_LANES*RX_WORD_BITS-1:0] rx_lane_o,
    output logic [          RX_MODULES*RX_WORD_BITS-1:0] rx_vld_o,
    output logic [          RX_MODULES*RX_WORD_BITS-1:0] rx_trk_o,
    output logic [                       RX_MODULES-1:0] rx_clk_lock_o
);
  localparam int unsigned M = NUM_MODULES;
  localparam int unsigned PL = PHY_LANES;
  localparam int unsigned W = WORD_BITS;
  localparam int unsigned RM = RX_MODULES;
  localparam int unsigned RW = RX_WORD_BITS;
  // Modules present on both sides.
  localparam int unsigned LM = (M < RM) ? M : RM;
  // Width conversion: each lane's bits not yet cut into a received word, LSB first.
  localparam bit CONVERT = (W != RW);
  localparam int unsigned BUF_BITS = 64;
  localparam int unsigned DMAX = dnb_fe_pkg::dnb_fe_lane_cfg::DELAY_MAX;
  localparam int unsigned SMAX = dnb_fe_pkg::dnb_fe_lane_cfg::SKEW_MAX;

  typedef logic [W-1:0] word_t;
  typedef logic [RW-1:0] rword_t;

  dnb_fe_pkg::dnb_fe_lane_cfg                cfg;

  // Base delay line, written every cycle at index cyc % DMAX.
  logic                       [  M*PL*W-1:0] dl_lane             [DMAX];
  logic                       [     M*W-1:0] dl_vld              [DMAX];
  logic                       [     M*W-1:0] dl_trk              [DMAX];
  logic                                      dl_valid            [DMAX];
  logic                       [       M-1:0] dl_en               [DMAX];
  longint unsigned                           cyc;
  // Per-lane history of the words delivered after the base delay, for the skew.
  rword_t                                    hist                [  RM] [  PL] [SMAX];
  rword_t                                    hist_vld            [  RM] [SMAX];
  int unsigned                               words_delivered     [  RM];
  int unsigned                               lock_cnt            [  RM];
  // Width conversion state per receiving module: gathered bits per lane and their count, and
  // cycles to wait before the next received word (the receiver's cadence).
  logic                       [BUF_BITS-1:0] cv_lane             [  RM] [  PL];
  logic                       [BUF_BITS-1:0] cv_vld              [  RM];
  logic                       [BUF_BITS-1:0] cv_trk              [  RM];
  int unsigned                               cv_bits             [  RM];
  int unsigned                               cv_wait             [  RM];
  // Clock source of the last cycle per receiving module (1: track lane).
  bit                                        trk_q               [  RM];
  // Bit error process: bits left to the next error on the lanes that take errors.
  longint unsigned                           err_gap;
  real                                       err_ber;
  int unsigned                               bit_errors_injected;

  function void set_cfg(dnb_fe_pkg::dnb_fe_lane_cfg c);
    cfg = c;
  endfunction

  // Bits to the next error for a bit error probability p (geometric distribution).
  function automatic longint unsigned draw_gap(real p);
    real u;
    if (p <= 0.0) return 64'hFFFF_FFFF_FFFF_FFFF;
    if (p >= 1.0) return 0;
    u = (real'($urandom) + 1.0) / 4294967297.0;
    return longint'($floor($ln(u) / $ln(1.0 - p)));
  endfunction

  // Flip the bits of one word that the error process hits.
  function automatic rword_t add_errors(rword_t w);
    rword_t r = w;
    int unsigned pos = 0;
    while (err_gap < 64'(RW - pos)) begin
      pos = pos + int'(err_gap);
      r[pos] = ~r[pos];
      bit_errors_injected++;
      pos++;
      err_gap = draw_gap(err_ber);
    end
    err_gap = err_gap - 64'(RW - pos);
    return r;
  endfunction

  // Behavioral model: one step per rising clock edge (blocking updates of the model state,
  // nonblocking updates of the outputs).
  initial begin
    forever begin
      @(posedge clk_i);
      step();
    end
  end

  // Cycles per received word at rate r: RX_WORD_BITS bits at 4 << r bits per cycle.
  function automatic int unsigned rx_period(logic [1:0] r);
    int unsigned bits_per_cycle = 4 << r;
    return (RW > bits_per_cycle) ? RW / bits_per_cycle : 1;
  endfunction

  // Received words of module m, after the wiring, for the received word cut in this cycle:
  // the transmitted words themselves when both sides have the same width, else RW bits of
  // each lane's bit stream. Returns 0 when no received word is complete in this cycle.
  function automatic bit cut_word(int m, bit tx_new, word_t w[PL], word_t wv, word_t wt,
                                  output rword_t r[PL], output rword_t rv, output rword_t rt);
    if (!CONVERT) begin
      for (int k = 0; k < PL; k++) r[k] = rword_t'(w[k]);
      rv = rword_t'(wv);
      rt = rword_t'(wt);
      return tx_new;
    end
    if (tx_new && cv_bits[m] + W <= BUF_BITS) begin
      for (int k = 0; k < PL; k++) begin
        cv_lane[m][k] = cv_lane[m][k] | (BUF_BITS'(w[k]) << cv_bits[m]);
      end
      cv_vld[m] = cv_vld[m] | (BUF_BITS'(wv) << cv_bits[m]);
      cv_trk[m] = cv_trk[m] | (BUF_BITS'(wt) << cv_bits[m]);
      cv_bits[m] += W;
    end
    if (cv_wait[m] > 0) cv_wait[m]--;
    if (cv_bits[m] < RW || cv_wait[m] > 0) return 1'b0;
    for (int k = 0; k < PL; k++) begin
      r[k] = cv_lane[m][k][RW-1:0];
      cv_lane[m][k] = cv_lane[m][k] >> RW;
    end
    rv = cv_vld[m][RW-1:0];
    rt = cv_trk[m][RW-1:0];
    cv_vld[m] = cv_vld[m] >> RW;
    cv_trk[m] = cv_trk[m] >> RW;
    cv_bits[m] -= RW;
    cv_wait[m] = rx_period(rx_rate_i) - 1;
    return 1'b1;
  endfunction

  function automatic void cv_clear(int m);
    cv_bits[m] = 0;
    cv_wait[m] = 0;
    cv_vld[m]  = '0;
    cv_trk[m]  = '0;
    for (int k = 0; k < PL; k++) cv_lane[m][k] = '0;
  endfunction

  task automatic step();
    if (cfg == null) cfg = new();
    if (!rst_ni) begin
      cyc <= 0;
      rx_word_valid_o <= '0;
      rx_lane_o <= '0;
      rx_vld_o <= '0;
      rx_trk_o <= '0;
      rx_clk_lock_o <= '0;
      for (int i = 0; i < DMAX; i++) begin
        dl_valid[i] = 1'b0;
        dl_en[i] = '0;
      end
      for (int m = 0; m < RM; m++) begin
        words_delivered[m] = 0;
        lock_cnt[m] = 0;
        trk_q[m] = 1'b0;
        cv_clear(m);
        for (int s = 0; s < SMAX; s++) begin
          hist_vld[m][s] = '0;
          for (int p = 0; p < PL; p++) hist[m][p][s] = '0;
        end
      end
      err_ber = cfg.ber;
      err_gap = draw_gap(err_ber);
      bit_errors_injected = 0;
    end else begin
      automatic int unsigned wr = int'(cyc % 64'(DMAX));
      automatic int unsigned d = (cfg.base_delay < 1) ? 1 : cfg.base_delay;
      automatic int unsigned rd;
      automatic logic [M*PL*W-1:0] in_lane = tx_lane_i;
      automatic logic [M*W-1:0] in_vld = tx_vld_i;
      automatic logic [M*W-1:0] in_trk = tx_trk_i;
      // Next outputs, built here and written with one nonblocking assignment each (words of
      // modules without a new word hold their value).
      automatic logic [RM*PL*RW-1:0] n_lane = rx_lane_o;
      automatic logic [RM*RW-1:0] n_vld = rx_vld_o;
      automatic logic [RM*RW-1:0] n_trk = rx_trk_o;
      automatic logic [RM-1:0] n_wv = '0;
      automatic logic [RM-1:0] n_lock = '0;
      if (d > DMAX) d = DMAX;
      for (int m = 0; m < M; m++) begin
        if (!tx_en_i[m]) begin
          in_lane[m*PL*W+:PL*W] = '0;
          in_vld[m*W+:W] = '0;
          in_trk[m*W+:W] = '0;
        end
      end
      dl_lane[wr] = in_lane;
      dl_vld[wr] = in_vld;
      dl_trk[wr] = in_trk;
      dl_valid[wr] = tx_word_valid_i;
      dl_en[wr] = tx_en_i;
      rd = (wr + DMAX - d + 1) % DMAX;
      if (cfg.ber != err_ber) begin
        err_ber = cfg.ber;
        err_gap = draw_gap(err_ber);
      end
      for (int m = 0; m < RM; m++) begin
        automatic bit lock_cond;
        automatic bit locked;
        automatic bit tx_new;
        automatic word_t w[PL];
        automatic word_t t;
        automatic rword_t r[PL];
        automatic rword_t rv;
        automatic rword_t rt;
        automatic bit trk = (rx_clk_trk_i[m] === 1'b1);
        lock_cond = tx_pll_lock_i && rx_pll_lock_i && (tx_rate_i == rx_rate_i);
        lock_cond = lock_cond && (trk ? !cfg.trk_fail[m] : !cfg.clk_fail[m]) && (m < LM);
        // The forwarded clock (and the track lane's) comes from the transmitting module.
        if (cfg.clk_needs_tx_en) lock_cond = lock_cond && ((dl_en[rd] >> m) & 1'b1) != 0;
        if (trk != trk_q[m]) lock_cnt[m] = 0;
        trk_q[m] = trk;
        if (!lock_cond) lock_cnt[m] = 0;
        else if (lock_cnt[m] <= cfg.clk_lock_delay) lock_cnt[m]++;
        locked = lock_cond && (lock_cnt[m] > cfg.clk_lock_delay);
        n_lock[m] = locked;
        if (!locked) cv_clear(m);
        tx_new = locked && (m < LM) && dl_valid[rd] && (cyc + 1 >= 64'(d));
        if (m < LM) begin
          // Wiring: reversal, then crossed pairs.
          for (int p = 0; p < PL; p++) begin
            automatic int k = cfg.reversed[m] ? (PL - 1 - p) : p;
            w[k] = dl_lane[rd][(m*PL+p)*W+:W];
          end
          foreach (cfg.crossed[i]) begin
            if (cfg.crossed[i].m == m && cfg.crossed[i].a < PL && cfg.crossed[i].b < PL) begin
              t = w[cfg.crossed[i].a];
              w[cfg.crossed[i].a] = w[cfg.crossed[i].b];
              w[cfg.crossed[i].b] = t;
            end
          end
        end else begin
          for (int p = 0; p < PL; p++) w[p] = '0;
        end
        if (locked && cut_word(
                m, tx_new, w, dl_vld[rd][m*W+:W], dl_trk[rd][m*W+:W], r, rv, rt
            )) begin
          automatic int unsigned n = words_delivered[m];
          automatic rword_t v;
          // Skew: lane k shows the word delivered skew[m][k] words ago.
          for (int k = 0; k < PL; k++) begin
            automatic rword_t o;
            hist[m][k][n%SMAX] = r[k];
            o = hist[m][k][(n+SMAX-(cfg.skew[m][k]%SMAX))%SMAX];
            if (cfg.err_lane[m][k]) o = add_errors(o);
            o = (o & ~cfg.stuck_mask[m][k][RW-1:0]) | (cfg.stuck_val[m][k][RW-1:0]
                & cfg.stuck_mask[m][k][RW-1:0]);
            n_lane[(m*PL+k)*RW+:RW] = o;
          end
          hist_vld[m][n%SMAX] = rv;
          v = hist_vld[m][(n+SMAX-(cfg.vld_skew[m]%SMAX))%SMAX];
          if (cfg.err_vld[m]) v = add_errors(v);
          v = (v & ~cfg.vld_stuck_mask[m][RW-1:0]) | (cfg.vld_stuck_val[m][RW-1:0]
              & cfg.vld_stuck_mask[m][RW-1:0]);
          n_vld[m*RW+:RW] = v;
          n_trk[m*RW+:RW] = rt;
          n_wv[m] = 1'b1;
          words_delivered[m] = n + 1;
          // Lost words (cfg.drop_cycles): the word was cut and is in the skew history, but the
          // receiver gets none; its outputs hold.
          if (cfg.drop_cycles[m] != 0) begin
            n_lane[m*PL*RW+:PL*RW] = rx_lane_o[m*PL*RW+:PL*RW];
            n_vld[m*RW+:RW] = rx_vld_o[m*RW+:RW];
            n_trk[m*RW+:RW] = rx_trk_o[m*RW+:RW];
            n_wv[m] = 1'b0;
            cfg.words_dropped[m]++;
          end
        end else begin
          n_wv[m] = 1'b0;
        end
        if (cfg.drop_cycles[m] != 0) cfg.drop_cycles[m]--;
      end
      rx_lane_o <= n_lane;
      rx_vld_o <= n_vld;
      rx_trk_o <= n_trk;
      rx_word_valid_o <= n_wv;
      rx_clk_lock_o <= n_lock;
      cyc <= cyc + 1;
    end
  endtask
endmodule
