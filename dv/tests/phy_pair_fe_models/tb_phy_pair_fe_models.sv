// Self-test of the front-end device models (dv/models/fe) that the PHY pair and top-level tests
// rely on, checked against expectations computed here from the models' documented behaviour:
//  - dnb_fe_lane_channel: random words every cycle through a channel with base delay 6,
//    per-lane skew, reversed wiring, a crossed pair, a stuck lane and a stuck bit; each
//    received word must equal the sent word of the lane the wiring maps, delayed by the base
//    delay plus the lane's skew in words; then bit errors at 1e-3 per bit on one lane must be
//    injected at that rate (within 25%) and only there; forwarded-clock lock must follow.
//  - dnb_fe_pll: pll_lock falls on a rate change and rises relock_cycles later.
//  - dnb_fe_sb_link: packets arrive after the set delay, in order, whole; a stall holds them;
//    a dropped packet is removed and a corrupted packet has its bit flipped.
module tb_phy_pair_fe_models;
  // Baseband-DFE widths: the widest lane vectors the models carry.
  localparam int unsigned M = 2;
  localparam int unsigned PL = 68;
  localparam int unsigned W = 16;
  localparam int unsigned DELAY = 6;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    tx_word_valid;
  logic                       [M*PL*W-1:0] tx_lane;
  logic                       [   M*W-1:0] tx_vld;
  logic                       [   M*W-1:0] tx_trk;
  logic                       [       1:0] rate_a;
  logic                       [       1:0] rate_b;
  logic                                    lock_a;
  logic                                    lock_b;
  logic                       [     M-1:0] rx_word_valid;
  logic                       [M*PL*W-1:0] rx_lane;
  logic                       [   M*W-1:0] rx_vld;
  logic                       [   M*W-1:0] rx_trk;
  logic                       [     M-1:0] rx_clk_lock;
  logic                       [      31:0] sb_tx_word;
  logic                                    sb_tx_valid;
  logic                       [      31:0] sb_rx_word;
  logic                                    sb_rx_valid;

  dnb_dv_pkg::dnb_dv_report                rpt;
  dnb_fe_pkg::dnb_fe_lane_cfg              ch;
  dnb_fe_pkg::dnb_fe_pll_cfg               pa;
  dnb_fe_pkg::dnb_fe_pll_cfg               pb;
  dnb_fe_pkg::dnb_fe_sb_cfg                sb;
  logic                       [M*PL*W-1:0] sent          [$];
  logic                       [   M*W-1:0] sent_vld      [$];
  bit                                      done;

  initial begin
    clk = 1'b0;
    forever #1000ps clk = ~clk;
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(200000),
      .NAME      ("phy_pair_fe_models")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done)
  );

  dnb_fe_pll #(
      .NUM_MODULES(M)
  ) u_pll_a (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .rate_i    (rate_a),
      .tx_eq_i   ('0),
      .rx_eq_i   ('0),
      .pll_lock_o(lock_a)
  );

  dnb_fe_pll #(
      .NUM_MODULES(M)
  ) u_pll_b (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .rate_i    (rate_b),
      .tx_eq_i   ('0),
      .rx_eq_i   ('0),
      .pll_lock_o(lock_b)
  );

  dnb_fe_lane_channel #(
      .NUM_MODULES(M),
      .PHY_LANES  (PL),
      .WORD_BITS  (W)
  ) u_ch (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tx_word_valid_i(tx_word_valid),
      .tx_lane_i      (tx_lane),
      .tx_vld_i       (tx_vld),
      .tx_trk_i       (tx_trk),
      .tx_en_i        ('1),
      .tx_rate_i      (rate_a),
      .tx_pll_lock_i  (lock_a),
      .rx_rate_i      (rate_b),
      .rx_pll_lock_i  (lock_b),
      .rx_word_valid_o(rx_word_valid),
      .rx_lane_o      (rx_lane),
      .rx_vld_o       (rx_vld),
      .rx_trk_o       (rx_trk),
      .rx_clk_lock_o  (rx_clk_lock)
  );

  dnb_fe_sb_link u_sb (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .tx_word_i (sb_tx_word),
      .tx_valid_i(sb_tx_valid),
      .rx_word_o (sb_rx_word),
      .rx_valid_o(sb_rx_valid)
  );

  // TX lane p lands on RX lane k: reversal, then the crossed pair (2, 9).
  function automatic int unsigned rx_of_tx(int unsigned p);
    int unsigned k = PL - 1 - p;
    if (k == 2) k = 9;
    else if (k == 9) k = 2;
    return k;
  endfunction

  task automatic send_packet(logic [31:0] w0, logic [31:0] w1);
    @(negedge clk);
    sb_tx_valid = 1'b1;
    sb_tx_word  = w0;
    @(negedge clk);
    sb_tx_word = w1;
    @(negedge clk);
    sb_tx_valid = 1'b0;
  endtask

  // Wait for the next packet on the receive side; returns its two words and arrival cycle.
  task automatic recv_packet(output logic [31:0] w0, output logic [31:0] w1, output int unsigned at,
                             input int unsigned max_wait);
    at = 0;
    w0 = 'x;
    w1 = 'x;
    while (!sb_rx_valid && at < max_wait) begin
      @(posedge clk);
      at++;
    end
    if (at >= max_wait) return;
    w0 = sb_rx_word;
    @(posedge clk);
    rpt.check(sb_rx_valid, "sideband packet cut short");
    w1 = sb_rx_word;
    @(posedge clk);
    rpt.check(!sb_rx_valid, "no idle cycle after a sideband packet");
  endtask

  initial begin
    int unsigned errs_before;
    int unsigned n_err_words;
    logic [31:0] w0;
    logic [31:0] w1;
    int unsigned at;
    rpt = new("phy_pair_fe_models");
    ch = new();
    pa = new();
    pb = new();
    sb = new();
    done = 1'b0;
    rst_n = 1'b0;
    tx_word_valid = 1'b0;
    tx_lane = '0;
    tx_vld = '0;
    tx_trk = '0;
    rate_a = 2'd1;
    rate_b = 2'd1;
    sb_tx_valid = 1'b0;
    sb_tx_word = '0;
    ch.base_delay = DELAY;
    for (int k = 0; k < PL; k++) ch.set_skew(0, k, k % 4);
    for (int k = 0; k < PL; k++) ch.set_skew(1, k, k % 3);
    ch.vld_skew[0] = 2;
    ch.reversed[0] = 1'b1;
    ch.cross_lanes(0, 2, 9);
    ch.set_stuck(0, 5, 1'b1);
    ch.set_stuck_bit(0, 7, 3, 1'b0);
    pa.relock_cycles = 100;
    pb.relock_cycles = 150;
    pa.initial_lock_cycles = 10;
    pb.initial_lock_cycles = 10;
    sb.delay = 4;
    u_ch.set_cfg(ch);
    u_pll_a.set_cfg(pa);
    u_pll_b.set_cfg(pb);
    u_sb.set_cfg(sb);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    // Forwarded clock: both PLLs lock after 10 cycles, the clock clk_lock_delay (16) later.
    repeat (40) @(posedge clk);
    rpt.check(lock_a && lock_b && rx_clk_lock[0], "PLLs and forwarded clock not locked");
    // Lane words: a word every cycle; check every received word.
    fork
      begin
        for (int n = 0; n < 3000; n++) begin
          @(negedge clk);
          tx_word_valid = 1'b1;
          for (int p = 0; p < M * PL; p++) tx_lane[p*W+:W] = W'($urandom);
          tx_vld = (M * W)'({$urandom, $urandom});
          tx_trk = {M{16'hAAAA}};
          sent.push_back(tx_lane);
          sent_vld.push_back(tx_vld);
        end
        @(negedge clk);
        tx_word_valid = 1'b0;
      end
      begin
        int unsigned nrx = 0;
        int unsigned first = 0;
        int unsigned c = 0;
        while (nrx < 3000) begin
          @(posedge clk);
          c++;
          if (rx_word_valid[0]) begin
            if (nrx == 0) first = c;
            rpt.check(rx_word_valid == '1, "modules received words in different cycles");
            // Module 0 is rewired and has faults; module 1 is straight, skew only.
            for (int p = 0; p < PL; p++) begin
              automatic int unsigned k = rx_of_tx(p);
              automatic int unsigned s = k % 4;
              automatic logic [W-1:0] e;
              e = (nrx >= s) ? sent[nrx-s][p*W+:W] : '0;
              if (k == 5) e = '1;
              if (k == 7) e[3] = 1'b0;
              rpt.check(rx_lane[k*W+:W] === e, $sformatf(
                        "word %0d RX lane %0d (TX lane %0d): got %h expected %h",
                        nrx,
                        k,
                        p,
                        rx_lane[k*W+:W],
                        e
                        ));
              e = (nrx >= p % 3) ? sent[nrx-p%3][(PL+p)*W+:W] : '0;
              rpt.check(
                  rx_lane[(PL+p)*W+:W] === e, $sformatf(
                  "word %0d module 1 lane %0d: got %h expected %h", nrx, p, rx_lane[(PL+p)*W+:W], e
                  ));
            end
            rpt.check(rx_vld[W-1:0] === ((nrx >= 2) ? sent_vld[nrx-2][W-1:0] : '0), $sformatf(
                      "word %0d valid lane %h", nrx, rx_vld));
            rpt.check(rx_vld[2*W-1:W] === sent_vld[nrx][2*W-1:W], "module 1 valid lane");
            rpt.check(rx_trk === {M{16'hAAAA}}, "track lane");
            nrx++;
          end
        end
        rpt.check(first == DELAY + 1, $sformatf(
                  "first word after %0d edges, expected %0d", first, DELAY + 1));
      end
    join
    // Bit errors: 1e-3 per bit on RX lane 11 only, 20,000 words = 320,000 bits -> 320 errors.
    ch.clear_faults();
    ch.reversed[0] = 1'b0;
    for (int k = 0; k < PL; k++) begin
      ch.set_skew(0, k, 0);
      ch.set_skew(1, k, 0);
    end
    ch.vld_skew[0] = 0;
    ch.set_errors(1.0e-3, 0, 11);
    errs_before = u_ch.bit_errors_injected;
    n_err_words = 0;
    tx_lane = '0;
    tx_word_valid = 1'b1;
    repeat (DELAY + 2) @(posedge clk);
    for (int n = 0; n < 20000; n++) begin
      @(posedge clk);
      for (int k = 0; k < M * PL; k++) begin
        if (k != 11) rpt.check(rx_lane[k*W+:W] == '0, $sformatf("error on lane %0d", k));
      end
      if (rx_lane[11*W+:W] != '0) n_err_words++;
    end
    tx_word_valid = 1'b0;
    begin
      automatic int unsigned ne = u_ch.bit_errors_injected - errs_before;
      $display("MEASURED phy_pair_fe_models bit_errors %0d of 320 expected", ne);
      rpt.check(ne >= 240 && ne <= 400, $sformatf(
                "%0d bit errors injected, expected 320 +- 25%%", ne));
      rpt.check(n_err_words > 0 && n_err_words <= ne, $sformatf(
                "%0d corrupted words for %0d errors", n_err_words, ne));
    end
    ch.set_errors(0.0, 0, 11);
    // PLL relock: B changes rate; pll_lock of B low at once, high 150 cycles later, the
    // forwarded clock unlocked meanwhile (rates differ until A follows).
    @(negedge clk);
    rate_b = 2'd0;
    @(posedge clk);
    @(posedge clk);
    rpt.check(!lock_b && lock_a, "B's pll_lock did not fall on its rate change");
    rpt.check(!rx_clk_lock[0], "forwarded clock locked across different rates");
    rate_a = 2'd0;
    at = 0;
    while (!lock_b && at < 1000) begin
      @(posedge clk);
      at++;
    end
    rpt.check(at >= 145 && at <= 152, $sformatf("B relocked after %0d cycles, expected 150", at));
    // Sideband: delay, order, stall, drop and corrupt.
    send_packet(32'h1111_0001, 32'h2222_0001);
    recv_packet(w0, w1, at, 100);
    rpt.check(w0 == 32'h1111_0001 && w1 == 32'h2222_0001, $sformatf("packet %h %h", w0, w1));
    // recv_packet starts counting when send_packet returns, 2.5 cycles after the first word
    // was presented, and sees a word one edge after it appears: delay 4 reads as 3.
    rpt.check(at == sb.delay - 1, $sformatf(
              "sideband delay read %0d, expected %0d", at, sb.delay - 1));
    sb.stall = 1'b1;
    send_packet(32'h1111_0002, 32'h2222_0002);
    send_packet(32'h1111_0003, 32'h2222_0003);
    repeat (30) @(posedge clk);
    rpt.check(!sb_rx_valid, "packet delivered during a stall");
    sb.stall = 1'b0;
    recv_packet(w0, w1, at, 100);
    rpt.check(w0 == 32'h1111_0002 && w1 == 32'h2222_0002, $sformatf("after stall %h %h", w0, w1));
    recv_packet(w0, w1, at, 100);
    rpt.check(w0 == 32'h1111_0003 && w1 == 32'h2222_0003, $sformatf("after stall %h %h", w0, w1));
    sb.drop_packets = 1;
    sb.corrupt_packets = 1;
    sb.corrupt_bit = 5;
    send_packet(32'h1111_0004, 32'h2222_0004);
    send_packet(32'h1111_0005, 32'h2222_0005);
    recv_packet(w0, w1, at, 100);
    rpt.check(w0 == (32'h1111_0005 ^ 32'h20) && w1 == 32'h2222_0005, $sformatf(
              "drop then corrupt: got %h %h", w0, w1));
    recv_packet(w0, w1, at, 40);
    rpt.check(at >= 40, "a dropped packet was delivered");
    rpt.summary();
    done = 1'b1;
    dnb_dv_pkg::dnb_dv_report::final_report("phy_pair_fe_models");
    $finish;
  end
endmodule
