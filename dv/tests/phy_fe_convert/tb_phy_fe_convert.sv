// Self-test of the mainband channel model (dnb_fe_lane_channel) between sides of different
// lane word widths and module counts, against expectations computed here from its documented
// behaviour: each lane is a bit stream, bit j of a word sent j-th, cut into received words from
// the first bit after the forwarded clock locked, one received word per RX_WORD_BITS /
// (4 << rate) cycles, only on the modules both sides have.
//  - u_wide: 1 module of 16-bit words into 2 modules of 8-bit words, at rate 1 (a 16-bit word
//    every 2nd cycle); the received 8-bit words, in order, are the sent bits from a word
//    boundary on, one word per cycle; receiving module 1 (no partner) never locks.
//  - u_narrow: 2 modules of 8-bit words into 1 module of 16-bit words, at rate 1 (an 8-bit
//    word every cycle); each received word joins two sent words, low byte first, one word
//    every 2nd cycle; sending module 1 (no partner) goes nowhere.
// Also checks base delay, skew in received words and a stuck received lane on u_wide, and the
// clock repair input: with the forwarded clock failed, rx_clk_trk moves the module to its
// track-lane clock, which locks clk_lock_delay cycles later and delivers words again until
// trk_fail.
module tb_phy_fe_convert;
  localparam int unsigned PL = 4;
  localparam int unsigned N = 400;  // words sent per lane

  logic clk;
  logic rst_n;
  bit done;

  dnb_dv_pkg::dnb_dv_report rpt;
  dnb_fe_pkg::dnb_fe_lane_cfg cfg_w;
  dnb_fe_pkg::dnb_fe_lane_cfg cfg_n;

  logic w_tx_valid;
  logic [PL*16-1:0] w_tx_lane;
  logic [15:0] w_tx_vld;
  logic [1:0] w_rx_wv;
  logic [2*PL*8-1:0] w_rx_lane;
  logic [15:0] w_rx_vld;
  logic [15:0] w_rx_trk;
  logic [1:0] w_rx_lock;
  logic [1:0] w_rx_trk_sel;
  logic n_tx_valid;
  logic [2*PL*8-1:0] n_tx_lane;
  logic [15:0] n_tx_vld;
  logic [0:0] n_rx_wv;
  logic [PL*16-1:0] n_rx_lane;
  logic [15:0] n_rx_vld;
  logic [15:0] n_rx_trk;
  logic [0:0] n_rx_lock;

  initial begin
    clk = 1'b0;
    forever #1000ps clk = ~clk;
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(20000),
      .NAME      ("phy_fe_convert")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done)
  );

  dnb_fe_lane_channel #(
      .NUM_MODULES (1),
      .PHY_LANES   (PL),
      .WORD_BITS   (16),
      .RX_MODULES  (2),
      .RX_WORD_BITS(8)
  ) u_wide (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tx_word_valid_i(w_tx_valid),
      .tx_lane_i      (w_tx_lane),
      .tx_vld_i       (w_tx_vld),
      .tx_trk_i       (16'hAAAA),
      .tx_en_i        (1'b1),
      .tx_rate_i      (2'd1),
      .tx_pll_lock_i  (1'b1),
      .rx_rate_i      (2'd1),
      .rx_pll_lock_i  (1'b1),
      .rx_clk_trk_i   (w_rx_trk_sel),
      .rx_word_valid_o(w_rx_wv),
      .rx_lane_o      (w_rx_lane),
      .rx_vld_o       (w_rx_vld),
      .rx_trk_o       (w_rx_trk),
      .rx_clk_lock_o  (w_rx_lock)
  );

  dnb_fe_lane_channel #(
      .NUM_MODULES (2),
      .PHY_LANES   (PL),
      .WORD_BITS   (8),
      .RX_MODULES  (1),
      .RX_WORD_BITS(16)
  ) u_narrow (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tx_word_valid_i(n_tx_valid),
      .tx_lane_i      (n_tx_lane),
      .tx_vld_i       (n_tx_vld),
      .tx_trk_i       (16'hAAAA),
      .tx_en_i        (2'b11),
      .tx_rate_i      (2'd1),
      .tx_pll_lock_i  (1'b1),
      .rx_rate_i      (2'd1),
      .rx_pll_lock_i  (1'b1),
      .rx_word_valid_o(n_rx_wv),
      .rx_lane_o      (n_rx_lane),
      .rx_vld_o       (n_rx_vld),
      .rx_trk_o       (n_rx_trk),
      .rx_clk_lock_o  (n_rx_lock)
  );

  // Bit streams per lane (LSB of each word first): sent (module 0) and received.
  bit w_sent[PL][$];
  bit w_got[PL][$];
  bit w_vsent[$];
  bit w_vgot[$];
  bit n_sent[PL][$];
  bit n_got[PL][$];
  int unsigned w_words;
  int unsigned n_words;
  int unsigned w_gap_bad;
  int unsigned n_gap_bad;
  int unsigned w_last;
  int unsigned n_last;
  int unsigned cyc;
  int unsigned m1_words;

  // The received stream must equal the sent stream from some word boundary on (the words
  // before the forwarded clock locked are lost); returns the number of bits compared.
  function automatic int unsigned match(bit sent[$], bit got[$], int unsigned wb, string what);
    int unsigned off;
    bit ok;
    for (off = 0; off + got.size() <= sent.size(); off += wb) begin
      ok = 1'b1;
      for (int unsigned i = 0; i < got.size() && ok; i++) if (got[i] != sent[off+i]) ok = 1'b0;
      if (ok) break;
    end
    rpt.check(got.size() > 0 && off + got.size() <= sent.size(), $sformatf(
              "%s: received %0d bits are not the sent stream from a word boundary", what, got.size()
              ));
    return got.size();
  endfunction

  initial begin
    automatic int unsigned skew_lane = 2;
    rpt   = new("phy_fe_convert");
    cfg_w = new();
    cfg_n = new();
    u_wide.set_cfg(cfg_w);
    u_narrow.set_cfg(cfg_n);
    rst_n = 1'b0;
    w_tx_valid = 1'b0;
    n_tx_valid = 1'b0;
    w_rx_trk_sel = '0;
    w_tx_lane = '0;
    n_tx_lane = '0;
    w_tx_vld = '0;
    n_tx_vld = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cyc   = 0;
    fork
      // Senders: u_wide a 16-bit word every 2nd cycle, u_narrow an 8-bit word every cycle.
      for (int unsigned t = 0; t < 2 * N; t++) begin
        @(negedge clk);
        w_tx_valid = (t % 2 == 0);
        if (w_tx_valid) begin
          for (int unsigned k = 0; k < PL; k++) begin
            w_tx_lane[k*16+:16] = 16'($urandom);
            for (int unsigned j = 0; j < 16; j++) w_sent[k].push_back(w_tx_lane[k*16+j]);
          end
          w_tx_vld = 16'($urandom);
          for (int unsigned j = 0; j < 16; j++) w_vsent.push_back(w_tx_vld[j]);
        end
        n_tx_valid = 1'b1;
        for (int unsigned k = 0; k < PL; k++) begin
          n_tx_lane[k*8+:8] = 8'($urandom);
          n_tx_lane[(PL+k)*8+:8] = 8'($urandom);
          for (int unsigned j = 0; j < 8; j++) n_sent[k].push_back(n_tx_lane[k*8+j]);
        end
        n_tx_vld = 16'($urandom);
        if (t == 2 * N - 1) begin
          @(negedge clk);
          w_tx_valid = 1'b0;
          n_tx_valid = 1'b0;
        end
      end
      // Receivers.
      forever begin
        @(posedge clk);
        cyc++;
        if (w_rx_wv[1] || w_rx_lock[1]) m1_words++;
        if (w_rx_wv[0]) begin
          if (w_words > 4 && cyc - w_last != 1) w_gap_bad++;
          w_last = cyc;
          w_words++;
          for (int unsigned k = 0; k < PL; k++) begin
            for (int unsigned j = 0; j < 8; j++) w_got[k].push_back(w_rx_lane[k*8+j]);
          end
          for (int unsigned j = 0; j < 8; j++) w_vgot.push_back(w_rx_vld[j]);
          rpt.check(w_rx_trk[7:0] == 8'hAA, "u_wide: track lane word is not 8'hAA");
        end
        if (n_rx_wv[0]) begin
          if (n_words > 4 && cyc - n_last != 2) n_gap_bad++;
          n_last = cyc;
          n_words++;
          for (int unsigned k = 0; k < PL; k++) begin
            for (int unsigned j = 0; j < 16; j++) n_got[k].push_back(n_rx_lane[k*16+j]);
          end
        end
      end
    join_any
    repeat (20) @(posedge clk);
    for (int unsigned k = 0; k < PL; k++) begin
      void'(match(w_sent[k], w_got[k], 16, $sformatf("u_wide lane %0d", k)));
      void'(match(n_sent[k], n_got[k], 8, $sformatf("u_narrow lane %0d", k)));
    end
    void'(match(w_vsent, w_vgot, 16, "u_wide valid lane"));
    rpt.check(w_words > N, $sformatf("u_wide: %0d words received, expected over %0d", w_words, N));
    rpt.check(n_words > N / 2, $sformatf("u_narrow: %0d words received", n_words));
    rpt.check(w_gap_bad == 0, $sformatf(
              "u_wide: %0d received words off the 1-cycle cadence", w_gap_bad));
    rpt.check(n_gap_bad == 0, $sformatf(
              "u_narrow: %0d received words off the 2-cycle cadence", n_gap_bad));
    rpt.check(m1_words == 0, "u_wide: receiving module 1 has no partner but locked or got words");
    // A stuck received lane and skew in received words on u_wide.
    cfg_w.set_stuck(0, 1, 1'b1);
    cfg_w.set_skew(0, skew_lane, 3);
    repeat (10) @(posedge clk);
    fork
      for (int unsigned t = 0; t < 40; t++) begin
        @(negedge clk);
        w_tx_valid = (t % 2 == 0);
        w_tx_lane  = '0;
        // One 16-bit word of ones: two 8-bit words of ones on every lane.
        if (t == 20) w_tx_lane = '1;
        if (t == 39) w_tx_valid = 1'b0;
      end
      begin
        automatic int unsigned pos0 = 0;
        automatic int unsigned pos2 = 0;
        automatic int unsigned n = 0;
        repeat (80) begin
          @(posedge clk);
          if (w_rx_wv[0]) begin
            n++;
            rpt.check(w_rx_lane[1*8+:8] == 8'hFF, "u_wide: stuck-at-one lane 1 not all ones");
            if (w_rx_lane[0*8+:8] == 8'hFF && pos0 == 0) pos0 = n;
            if (w_rx_lane[2*8+:8] == 8'hFF && pos2 == 0) pos2 = n;
          end
        end
        rpt.check(
            pos0 > 0 && pos2 == pos0 + 3, $sformatf(
            "u_wide: lane 2 skewed by 3 received words: ones at word %0d, lane 0 at %0d", pos2, pos0
            ));
      end
    join
    // Clock repair: forwarded clock lost, then the track-lane clock.
    begin
      automatic int unsigned lock_at = 0;
      automatic int unsigned words = 0;
      cfg_w.clk_fail[0] = 1'b1;
      fork
        for (int unsigned t = 0; t < 200; t++) begin
          @(negedge clk);
          w_tx_valid = (t % 2 == 0);
          if (t == 199) w_tx_valid = 1'b0;
        end
        begin
          repeat (10) @(posedge clk);
          rpt.check(!w_rx_lock[0] && !w_rx_wv[0], "u_wide: locked with the forwarded clock failed");
          @(negedge clk);
          w_rx_trk_sel[0] = 1'b1;
          for (int unsigned c = 1; c <= 60; c++) begin
            @(posedge clk);
            if (w_rx_lock[0] && lock_at == 0) lock_at = c;
            if (w_rx_wv[0]) words++;
          end
          rpt.check(lock_at == cfg_w.clk_lock_delay + 2, $sformatf(
                    "u_wide: track clock locked %0d cycles after rx_clk_trk, expected %0d",
                    lock_at,
                    cfg_w.clk_lock_delay + 2
                    ));
          rpt.check(words > 20, $sformatf("u_wide: %0d words on the track clock", words));
          cfg_w.trk_fail[0] = 1'b1;
          repeat (3) @(posedge clk);
          rpt.check(!w_rx_lock[0], "u_wide: still locked with the track clock failed");
        end
      join
    end
    done = 1'b1;
    rpt.summary();
    dnb_dv_pkg::dnb_dv_report::final_report("phy_fe_convert");
    $finish;
  end
endmodule
