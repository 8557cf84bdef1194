// Mainband channel device model, one direction: from the transmitting die's front-end outputs
// (flat, as the top level's fe_tx_* ports) to the receiving die's front-end inputs (fe_rx_*).
// Lane vectors are module-major: lane p of module m is [(m*PHY_LANES + p)*WORD_BITS +: WORD_BITS].
// Function: in each cycle with tx_word_valid the transmitter's words (zero for a module with
// tx_en low) enter the channel; cfg.base_delay cycles later they reach the receiver, rewired
// (reversal, crossed lanes), skewed per lane in whole words, with stuck lanes and random bit
// errors applied (dnb_fe_lane_cfg), together with rx_word_valid[m]. The track lane is delayed
// only. rx_clk_lock[m] models the forwarded clock: high cfg.clk_lock_delay cycles after both
// PLLs are locked at the same rate, low at once when either unlocks, the rates differ or
// cfg.clk_fail[m]; no words are delivered to a module whose clock is not locked.
// Latency: a word on the tx inputs in cycle t is on the rx outputs in cycle t + base_delay (plus
// its lane's skew in words). No handshake; the receiver takes each word with rx_word_valid.
// Configuration: set_cfg(c) before or during the run (else a default object: 6 cycles, no
// skew, no faults); change base_delay only while the transmitter sends no words.
// Counters readable by the test: words_delivered[m], bit_errors_injected.
module dnb_fe_lane_channel #(
    parameter int unsigned NUM_MODULES = 1,
    parameter int unsigned PHY_LANES   = 18,
    parameter int unsigned WORD_BITS   = 8
) (
    // Link clock and reset of the test bench (synchronous, active low)
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Transmitting die: mainband outputs, rate and PLL lock
    input  logic                                       tx_word_valid_i,
    input  logic [NUM_MODULES*PHY_LANES*WORD_BITS-1:0] tx_lane_i,
    input  logic [          NUM_MODULES*WORD_BITS-1:0] tx_vld_i,
    input  logic [          NUM_MODULES*WORD_BITS-1:0] tx_trk_i,
    input  logic [                    NUM_MODULES-1:0] tx_en_i,
    input  logic [                                1:0] tx_rate_i,
    input  logic                                       tx_pll_lock_i,
    // Receiving die: its rate and PLL lock, and its mainband inputs
    input  logic [                                1:0] rx_rate_i,
    input  logic                                       rx_pll_lock_i,
    output logic [                    NUM_MODULES-1:0] rx_word_valid_o,
    output logic [NUM_MODULES*PHY_LANES*WORD_BITS-1:0] rx_lane_o,
    output logic [          NUM_MODULES*WORD_BITS-1:0] rx_vld_o,
    output logic [          NUM_MODULES*WORD_BITS-1:0] rx_trk_o,
    output logic [                    NUM_MODULES-1:0] rx_clk_lock_o
);
  localparam int unsigned M = NUM_MODULES;
  localparam int unsigned PL = PHY_LANES;
  localparam int unsigned W = WORD_BITS;
  localparam int unsigned DMAX = dnb_fe_pkg::dnb_fe_lane_cfg::DELAY_MAX;
  localparam int unsigned SMAX = dnb_fe_pkg::dnb_fe_lane_cfg::SKEW_MAX;

  typedef logic [W-1:0] word_t;

  dnb_fe_pkg::dnb_fe_lane_cfg              cfg;

  // Base delay line, written every cycle at index cyc % DMAX.
  logic                       [M*PL*W-1:0] dl_lane             [DMAX];
  logic                       [   M*W-1:0] dl_vld              [DMAX];
  logic                       [   M*W-1:0] dl_trk              [DMAX];
  logic                                    dl_valid            [DMAX];
  longint unsigned                         cyc;
  // Per-lane history of the words delivered after the base delay, for the skew.
  word_t                                   hist                [   M] [  PL] [SMAX];
  word_t                                   hist_vld            [   M] [SMAX];
  int unsigned                             words_delivered     [   M];
  int unsigned                             lock_cnt            [   M];
  // Bit error process: bits left to the next error on the lanes that take errors.
  longint unsigned                         err_gap;
  real                                     err_ber;
  int unsigned                             bit_errors_injected;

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
  function automatic word_t add_errors(word_t w);
    word_t r = w;
    int unsigned pos = 0;
    while (err_gap < 64'(W - pos)) begin
      pos = pos + int'(err_gap);
      r[pos] = ~r[pos];
      bit_errors_injected++;
      pos++;
      err_gap = draw_gap(err_ber);
    end
    err_gap = err_gap - 64'(W - pos);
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

  task automatic step();
    if (cfg == null) cfg = new();
    if (!rst_ni) begin
      cyc <= 0;
      rx_word_valid_o <= '0;
      rx_lane_o <= '0;
      rx_vld_o <= '0;
      rx_trk_o <= '0;
      rx_clk_lock_o <= '0;
      for (int i = 0; i < DMAX; i++) dl_valid[i] = 1'b0;
      for (int m = 0; m < M; m++) begin
        words_delivered[m] = 0;
        lock_cnt[m] = 0;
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
      automatic logic [M*PL*W-1:0] n_lane = rx_lane_o;
      automatic logic [M*W-1:0] n_vld = rx_vld_o;
      automatic logic [M*W-1:0] n_trk = rx_trk_o;
      automatic logic [M-1:0] n_wv = '0;
      automatic logic [M-1:0] n_lock = '0;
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
      rd = (wr + DMAX - d + 1) % DMAX;
      if (cfg.ber != err_ber) begin
        err_ber = cfg.ber;
        err_gap = draw_gap(err_ber);
      end
      for (int m = 0; m < M; m++) begin
        automatic bit lock_cond;
        automatic bit locked;
        lock_cond = tx_pll_lock_i && rx_pll_lock_i && (tx_rate_i == rx_rate_i);
        lock_cond = lock_cond && !cfg.clk_fail[m];
        if (!lock_cond) lock_cnt[m] = 0;
        else if (lock_cnt[m] <= cfg.clk_lock_delay) lock_cnt[m]++;
        locked = lock_cond && (lock_cnt[m] > cfg.clk_lock_delay);
        n_lock[m] = locked;
        if (locked && dl_valid[rd] && (cyc + 1 >= 64'(d))) begin
          automatic word_t w[PL];
          automatic word_t t;
          automatic int unsigned n = words_delivered[m];
          automatic word_t v;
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
          // Skew: lane k shows the word delivered skew[m][k] words ago.
          for (int k = 0; k < PL; k++) begin
            automatic word_t o;
            hist[m][k][n%SMAX] = w[k];
            o = hist[m][k][(n+SMAX-(cfg.skew[m][k]%SMAX))%SMAX];
            if (cfg.err_lane[m][k]) o = add_errors(o);
            o = (o & ~cfg.stuck_mask[m][k][W-1:0]) | (cfg.stuck_val[m][k][W-1:0]
                & cfg.stuck_mask[m][k][W-1:0]);
            n_lane[(m*PL+k)*W+:W] = o;
          end
          hist_vld[m][n%SMAX] = dl_vld[rd][m*W+:W];
          v = hist_vld[m][(n+SMAX-(cfg.vld_skew[m]%SMAX))%SMAX];
          if (cfg.err_vld[m]) v = add_errors(v);
          n_vld[m*W+:W] = v;
          n_trk[m*W+:W] = dl_trk[rd][m*W+:W];
          n_wv[m] = 1'b1;
          words_delivered[m] = n + 1;
        end else begin
          n_wv[m] = 1'b0;
        end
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
