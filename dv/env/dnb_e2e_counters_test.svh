// dnb_e2e_counters_test: the flit and error counters (CNT_*) at the top, each
// against what was injected (part of dnb_env_pkg):
//  - flits: after CNT_CLR on a quiet link, random traffic without errors: each die's
//    CNT_FLIT_TX equals the partner's CNT_FLIT_RX, both nonzero;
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
    // Flits: a quiet link, cleared, traffic, quiet again.
    wait_lclk(3000);
    clear_both();
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < 8; i++) begin
        rd(d, cnt_names[i], v);
        rpt.check(v == 0, $sformatf("die %0d %s = %0d after CNT_CLR", d, cnt_names[i], v));
      end
    end
    traffic(n_bursts / 2, "flit counters");
    wait_lclk(3000);
    for (int d = 0; d < 2; d++) begin
      rd(d, "CNT_FLIT_TX", tx[d]);
      rd(d, "CNT_FLIT_RX", rx[d]);
    end
    rpt.info(
        $sformatf(
        "flits: A sent %0d, B received %0d; B sent %0d, A received %0d", tx[0], rx[1], tx[1], rx[0]
        ));
    rpt.check(tx[0] != 0 && tx[0] == rx[1], "CNT_FLIT_TX of die A differs from die B's RX");
    rpt.check(tx[1] != 0 && tx[1] == rx[0], "CNT_FLIT_TX of die B differs from die A's RX");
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
