// dnb_e2e_lane_counters_test: the per-lane error counters (LANE_SEL, LANE_ERR) of every
// physical lane of both dies at the top, against what was injected (part of dnb_env_pkg):
//  - a training without injected errors: every lane of both dies reads 0;
//  - a training with bit errors on one data lane of channel A to B (PATTERN_ERR_MAX raised so
//    the lane is kept): die B's count for that lane is nonzero, every other lane of both dies
//    reads 0;
//  - in ACTIVE, under traffic, bit errors on the valid lane of module 0 of channel A to B:
//    every lane of die B's module 0 counts the valid framing errors, all by the same number
//    (registers section, lane error counters: data words are scrambled and carry no per-lane
//    check, so the valid lane's framing is what a module's lanes count in data mode), and
//    die A's counts do not move; the traffic is delivered whole.
class dnb_e2e_lane_counters_test #(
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
  // LANE_ERR of every physical lane of die d.
  task read_lanes(int unsigned d, output int unsigned cnt[]);
    bit [31:0] v;
    cnt = new[num_modules * phy_lanes];
    for (int unsigned p = 0; p < num_modules * phy_lanes; p++) begin
      wr(d, "LANE_SEL", fval("LANE_SEL", "LANE", p));
      rd(d, "LANE_ERR", v);
      cnt[p] = fget("LANE_ERR", "COUNT", v);
    end
  endtask

  // After a training: die B's lane err_lane (if any) nonzero, every other lane zero.
  task check_trained(int err_lane, string what);
    int unsigned cnt[];
    for (int d = 0; d < 2; d++) begin
      read_lanes(d, cnt);
      foreach (cnt[p]) begin
        if (d == 1 && p == err_lane) begin
          rpt.check(cnt[p] != 0, $sformatf(
                    "%s: die B LANE_ERR of lane %0d is 0 with errors injected", what, p));
          rpt.info($sformatf("%s: die B LANE_ERR of lane %0d: %0d", what, p, cnt[p]));
        end else begin
          rpt.check(cnt[p] == 0, $sformatf(
                    "%s: die %0d LANE_ERR of lane %0d is %0d, no error injected", what, d, p, cnt[p]
                    ));
        end
      end
    end
  endtask

  virtual task body();
    int unsigned err_lane = 5;
    int unsigned waited;
    int unsigned a0[];
    int unsigned a1[];
    int unsigned b0[];
    int unsigned b1[];
    int unsigned delta;
    set_backpressure(90, 10);
    // A clean training.
    reset_and_train();
    check_trained(-1, "clean training");
    // Bit errors on one lane of channel A to B during training.
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    lane_cfg[0].set_errors(2.0e-3, 0, err_lane);
    ctrl.rst_n <= 1'b1;
    wr(1, "PATTERN", fval("PATTERN", "PATTERN_WORDS", 256) | fval("PATTERN", "PATTERN_ERR_MAX", 255
       ));
    wait_links_up(400000, "training with lane errors", waited);
    lane_cfg[0].clear_faults();
    check_trained(err_lane, "training with errors on one lane");
    // Valid lane errors in ACTIVE, under traffic.
    read_lanes(0, a0);
    read_lanes(1, b0);
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(500);
    lane_cfg[0].err_vld[0] = 1'b1;
    lane_cfg[0].ber = 2.0e-3;
    wait_lclk(2000);
    lane_cfg[0].clear_faults();
    wait_quiet(400000, "traffic with valid lane errors");
    read_lanes(0, a1);
    read_lanes(1, b1);
    delta = b1[0] - b0[0];
    rpt.check(b1[0] > b0[0], $sformatf(
              "valid lane errors in ACTIVE: die B LANE_ERR of lane 0 did not count (%0d, %0d)",
              b0[0],
              b1[0]
              ));
    rpt.info($sformatf("valid lane errors in ACTIVE: die B module 0 lanes counted %0d", delta));
    foreach (b1[p]) begin
      rpt.check(b1[p] - b0[p] == delta, $sformatf(
                "valid lane errors in ACTIVE: die B lane %0d counted %0d (from %0d), lane 0 %0d",
                p,
                b1[p] - b0[p],
                b0[p],
                delta
                ));
    end
    foreach (a1[p]) begin
      rpt.check(a1[p] == a0[p], $sformatf(
                "valid lane errors A to B: die A LANE_ERR of lane %0d moved from %0d to %0d",
                p,
                a0[p],
                a1[p]
                ));
    end
    traffic(n_bursts / 2, "after the lane counter checks");
  endtask
endclass
