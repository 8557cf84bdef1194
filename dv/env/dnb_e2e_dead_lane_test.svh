// dnb_e2e_dead_lane_test: a lane that dies on the active link (part of dnb_env_pkg). Under
// random traffic both ways, data lane 3 of module 0 of channel A to B goes to all zeros: the
// flits it carries fail CRC, replays escalate to a retrain, and the retrain repairs the lane
// with a spare. Checked: the link returns to ACTIVE, die B's LANE_FAIL shows lane 3, die A's
// CNT_RETRAIN counted the retrain and INT_STATUS.REPLAY_ESC is set, and nothing was lost,
// duplicated or reordered.
class dnb_e2e_dead_lane_test #(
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
  // The failed-lane mask of module m, receive direction of die d, from LANE_FAIL.
  task lane_fail_mask(int unsigned d, int unsigned m, output bit [127:0] mask);
    bit [31:0] w;
    mask = '0;
    for (int unsigned k = 0; k < (phy_lanes + 31) / 32; k++) begin
      wr(d, "LANE_FAIL_SEL", fval("LANE_FAIL_SEL", "WORD", k) | fval("LANE_FAIL_SEL", "MODULE", m));
      rd(d, "LANE_FAIL", w);
      mask[32*k+:32] = w;
    end
  endtask

  bit dropped;  // the link went down instead of repairing the lane

  virtual task body();
    bit [127:0] mask;
    bit [31:0] retrains;
    int unsigned waited;
    set_backpressure(90, 10);
    reset_and_train();
    wr(0, "CNT_CLR", fval("CNT_CLR", "CLEAR", 1));
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(1000);
    lane_cfg[0].set_stuck(0, 3, 1'b0);
    rpt.info("lane 3 of channel A to B dead");
    // A link that goes down instead of repairing the lane fails the test here, with the
    // substate it failed in; the model then expects the SLVERR answers that follow.
    dropped = 0;
    fork
      begin
        dnb_pkg::ltsm_state_e last[2];
        bit failed = 0;
        for (int k = 0; k < 200000 && !failed; k++) begin
          @(posedge ctrl.clk_i);
          for (int d = 0; d < 2; d++) begin
            if (env.probe[d].ltsm_state == dnb_pkg::LT_TRAINERROR && !failed) begin
              rpt.error($sformatf("dead lane: die %0d went to TRAINERROR from %s", d, last[d].name()
                        ));
              env.sb[0].model.link_lost = 1;
              env.sb[1].model.link_lost = 1;
              failed = 1;
              dropped = 1;
            end
            last[d] = env.probe[d].ltsm_state;
          end
        end
      end
    join_none
    waited = 0;
    while (env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE && waited < 100000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.probe[0].ltsm_state != dnb_pkg::LT_ACTIVE, "the dead lane caused no retrain");
    waited = 0;
    while (!dropped && !(links_up() && env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE) &&
           waited < 200000) begin
      wait_lclk(1);
      waited++;
    end
    if (dropped) begin
      // The link went down: what was outstanding is answered with SLVERR; end here.
      wait_quiet(200000, "after the link drop");
      return;
    end
    wait_links_up(200000, "after the dead lane", waited);
    waited = 0;
    while (env.probe[0].ltsm_state != dnb_pkg::LT_ACTIVE && waited < 200000) begin
      wait_lclk(1);
      waited++;
    end
    wait_quiet(400000, "after the dead lane");
    lane_fail_mask(1, 0, mask);
    rpt.check(mask[3] == 1'b1, $sformatf("die B LANE_FAIL 0x%0h without lane 3", mask));
    rd(0, "CNT_RETRAIN", retrains);
    rpt.check(retrains > 0, "CNT_RETRAIN did not count the retrain");
    rd(0, "INT_STATUS", retrains);
    rpt.check(fget("INT_STATUS", "REPLAY_ESC", retrains) != 0, $sformatf(
              "die A INT_STATUS 0x%08h without REPLAY_ESC", retrains));
  endtask
endclass
