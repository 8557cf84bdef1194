// dnb_e2e_counters_test: the flit and error counters (CNT_*) at the top, each
// against what was injected (part of dnb_env_pkg):
//  - flits: CNT_FLIT_TX and CNT_FLIT_RX of each die read exactly the flits the flit monitors
//    on that die's RDI (dnb_e2e_flit_mon) counted sent and received good between its CNT_CLR
//    and the read: right after the clear on a quiet link (where the adapter section's
//    periodic credit resend still sends CTRL flits), and after random traffic without errors
//    (nonzero). The clear and each read count only when no flit passed either monitor from
//    MON_MARGIN link cycles before the APB access to MON_MARGIN cycles after it, so that the
//    moment the access takes effect in the link clock domain does not matter; an access with
//    a flit in its window is repeated. No flit may be received bad meanwhile;
//  - CRC errors and replays: K single-byte corruptions (one lane word of one data lane for one
//    cycle), spaced, while die A saturates the link to die B: die B's CNT_CRC_ERR is K and die
//    A's CNT_REPLAY is K;
//  - bad sideband packets: K corrupted packets to die B: die B's CNT_SB_ERR is K;
//  - nothing injected: CNT_PROTO_DROP and CNT_SEQ_ERR stay zero; CNT_CLR zeroes all.
// CNT_RETRAIN is checked in dnb_e2e_retrain_count_test, the per-lane counters (LANE_ERR) in
// dnb_e2e_lane_counters_test.
class dnb_e2e_counters_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  string cnt_names[8] = '{
      "CNT_FLIT_TX",
      "CNT_FLIT_RX",
      "CNT_CRC_ERR",
      "CNT_REPLAY",
      "CNT_RETRAIN",
      "CNT_SB_ERR",
      "CNT_PROTO_DROP",
      "CNT_SEQ_ERR"
  };

  // Link cycles around an APB access in which no flit may pass the die's monitors for the
  // access to count (more than the adapter's and the APB crossing's latencies).
  localparam int unsigned MON_MARGIN = 64;
  localparam int unsigned MON_TRIES = 16;
  longint unsigned base_tx [2];  // monitor counts at the last exact clear of each die
  longint unsigned base_rx [2];
  longint unsigned base_bad[2];

  // Clears die d's counters with no flit near the access, and takes the monitors' counts.
  task clear_exact(int unsigned d);
    longint unsigned s0[3];
    bit ok = 0;
    for (int i = 0; i < MON_TRIES && !ok; i++) begin
      s0 = '{env.probe[d].flit_tx, env.probe[d].flit_rx, env.probe[d].flit_rx_bad};
      wait_lclk(MON_MARGIN);
      wr(d, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
      wait_lclk(MON_MARGIN);
      ok = s0[0] == env.probe[d].flit_tx && s0[1] == env.probe[d].flit_rx &&
          s0[2] == env.probe[d].flit_rx_bad;
    end
    rpt.check(ok, $sformatf("die %0d: no CNT_CLR without a flit near it in %0d tries", d, MON_TRIES
              ));
    base_tx[d]  = env.probe[d].flit_tx;
    base_rx[d]  = env.probe[d].flit_rx;
    base_bad[d] = env.probe[d].flit_rx_bad;
  endtask

  // Reads CNT_FLIT_TX or CNT_FLIT_RX of die d with no flit near the read and compares it with
  // the flits its monitor counted since the clear; returns the value read.
  task check_flits_exact(int unsigned d, string r, string what, output bit [31:0] v);
    longint unsigned s0;
    longint unsigned want;
    bit tx = (r == "CNT_FLIT_TX");
    bit ok = 0;
    for (int i = 0; i < MON_TRIES && !ok; i++) begin
      s0 = tx ? env.probe[d].flit_tx : env.probe[d].flit_rx;
      wait_lclk(MON_MARGIN);
      rd(d, r, v);
      wait_lclk(MON_MARGIN);
      ok = s0 == (tx ? env.probe[d].flit_tx : env.probe[d].flit_rx);
    end
    want = tx ? s0 - base_tx[d] : s0 - base_rx[d];
    rpt.check(
        ok, $sformatf(
        "%s: die %0d: no read of %s without a flit near it in %0d tries", what, d, r, MON_TRIES));
    rpt.check(v == 32'(want), $sformatf(
              "%s: die %0d %s = %0d, its RDI monitor counted %0d %s since CNT_CLR",
              what,
              d,
              r,
              v,
              want,
              tx ? "flits sent" : "flits received good"
              ));
    rpt.check(env.probe[d].flit_rx_bad == base_bad[d], $sformatf(
              "%s: die %0d received %0d bad flits with nothing injected",
              what,
              d,
              env.probe[d].flit_rx_bad - base_bad[d]
              ));
  endtask

  task clear_both();
    wr(0, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
    wr(1, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
  endtask

  task check_cnt(int unsigned d, string r, int unsigned want, string what);
    bit [31:0] v;
    rd(d, r, v);
    rpt.check(v == want, $sformatf("%s: die %0d %s = %0d, injected %0d", what, d, r, v, want));
  endtask

  virtual task body();
    bit [31:0] v;
    bit [31:0] tx[2];
    bit [31:0] rx[2];
    bit err;
    int unsigned k_crc = 5;
    int unsigned k_sb = 2;
    set_backpressure(100, 0);
    reset_and_train();
    // Flits: a quiet link, cleared, traffic, quiet again. The quiet phase lasts several
    // periods of the periodic credit resend (16 x CREDIT_TIMEOUT + 15 cycles).
    wait_lclk(3000);
    for (int d = 0; d < 2; d++) clear_exact(d);
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < 8; i++) begin
        if (cnt_names[i] == "CNT_FLIT_TX" || cnt_names[i] == "CNT_FLIT_RX") begin
          check_flits_exact(d, cnt_names[i], "quiet link after CNT_CLR", v);
        end else begin
          rd(d, cnt_names[i], v);
          rpt.check(v == 0, $sformatf("die %0d %s = %0d after CNT_CLR", d, cnt_names[i], v));
        end
      end
    end
    wait_lclk(4000);
    for (int d = 0; d < 2; d++) begin
      check_flits_exact(d, "CNT_FLIT_TX", "quiet link", tx[d]);
      check_flits_exact(d, "CNT_FLIT_RX", "quiet link", rx[d]);
    end
    rpt.info($sformatf(
             "quiet link: A sent %0d, received %0d; B sent %0d, received %0d flits",
             tx[0],
             rx[0],
             tx[1],
             rx[1]
             ));
    rpt.check(tx[0] != 0 && tx[1] != 0 && rx[0] != 0 && rx[1] != 0,
              "quiet link: no periodic CTRL flit in 4,000 cycles (the scenario was not reached)");
    traffic(n_bursts / 2, "flit counters");
    wait_lclk(3000);
    for (int d = 0; d < 2; d++) begin
      check_flits_exact(d, "CNT_FLIT_TX", "after traffic", tx[d]);
      check_flits_exact(d, "CNT_FLIT_RX", "after traffic", rx[d]);
    end
    rpt.info(
        $sformatf(
        "flits: A sent %0d, B received %0d; B sent %0d, A received %0d", tx[0], rx[1], tx[1], rx[0]
        ));
    rpt.check(tx[0] != 0 && tx[1] != 0 && rx[0] != 0 && rx[1] != 0,
              "after traffic: no flit counted on some die");
    // CRC errors: single-byte corruptions while die A saturates the link.
    clear_both();
    env.mgr_knobs[0].sparse_pct = 0;
    for (int i = 0; i < 40 * n_bursts; i++) begin
      env.mgr_drv[0].send(env.seq[0].make(
                          1,
                          MAX_ID_BITS'(i % 8),
                          MAX_ADDR_BITS'((i % 16) * 4096),
                          8'(4096 / (DW / 8) - 1),
                          3'($clog2(
                              DW / 8
                          )),
                          BURST_INCR
                          ));
    end
    wait_lclk(2000);
    for (int k = 0; k < k_crc; k++) begin
      // Byte 0 of lane 7's word forced to 0xA5 for one cycle (a byte that was 0xA5 already
      // is not corrupted: one chance in 256 per injection).
      lane_cfg[0].stuck_mask[0][7] = 16'h00FF;
      lane_cfg[0].stuck_val[0][7]  = 16'h00A5;
      wait_lclk(1);
      lane_cfg[0].stuck_mask[0][7] = '0;
      wait_lclk(3000);
      rpt.check(env.mgr_drv[0].w_q.size() != 0, "die A ran out of writes during the corruptions");
    end
    wait_quiet(400000, "CRC counter traffic");
    check_cnt(1, "CNT_CRC_ERR", k_crc, "one-byte corruptions");
    check_cnt(0, "CNT_REPLAY", k_crc, "one-byte corruptions");
    // Bad sideband packets.
    clear_both();
    wr(0, "SB_TMO", fval("SB_TMO", "SB_TIMEOUT", 2000));
    for (int k = 0; k < k_sb; k++) begin
      sb_cfg[0].corrupt_packets = 1;
      sb_cfg[0].corrupt_bit = 5;
      remote(0, 0, 16'(reg_offset("ID")), 32'h0, v, err, 2000);
      rpt.check(err, "a remote read in a corrupted packet did not fail");
    end
    check_cnt(1, "CNT_SB_ERR", k_sb, "corrupted sideband packets");
    for (int d = 0; d < 2; d++) begin
      check_cnt(d, "CNT_PROTO_DROP", 0, "nothing injected");
      check_cnt(d, "CNT_SEQ_ERR", 0, "nothing injected");
    end
    traffic(n_bursts / 2, "after the counter checks");
  endtask
endclass
