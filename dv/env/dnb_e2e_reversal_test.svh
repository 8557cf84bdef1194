// dnb_e2e_reversal_test: reversed wiring, and a lane failing right after reversal detect (part
// of dnb_env_pkg). Channel A to B is wired reversed on module 0 (TX lane p lands on RX lane
// PHY_LANES-1-p); as soon as die B's LTSM leaves MB_REVERSAL (reversal detected, lane repair
// next), its RX lane 4 sticks at zeros. The links must train: die A's STATUS.REVERSED shows
// module 0 (its transmitter drives the lanes reversed, as die B's receiver found; die B's
// does not), die B's LANE_FAIL shows lane 4, and random traffic with
// backpressure is delivered intact. Reached: die B was in MB_REVERSAL and the lane failed in
// the next substate.
class dnb_e2e_reversal_test #(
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

  virtual task body();
    bit [127:0] mask;
    bit [31:0] st;
    bit failed_after = 0;
    lane_cfg[0].reversed[0] = 1'b1;
    set_backpressure(70, 25);
    fork
      begin
        // Die B's receiver: the cycle its LTSM leaves MB_REVERSAL, lane 4 fails.
        wait (env.probe[1].ltsm_state == dnb_pkg::LT_MB_REVERSAL);
        wait (env.probe[1].ltsm_state != dnb_pkg::LT_MB_REVERSAL);
        lane_cfg[0].set_stuck(0, 4, 1'b0);
        failed_after = (env.probe[1].ltsm_state == dnb_pkg::LT_MB_REPAIRMB);
        rpt.info($sformatf("lane 4 failed as die B entered %s", env.probe[1].ltsm_state.name()));
      end
    join_none
    reset_and_train();
    rpt.check(failed_after, "the lane did not fail right after reversal detect");
    rd(0, "STATUS", st);
    rpt.check(fget("STATUS", "REVERSED", st) == 1, $sformatf(
              "die A STATUS.REVERSED %0b, expected module 0", fget("STATUS", "REVERSED", st)));
    rd(1, "STATUS", st);
    rpt.check(fget("STATUS", "REVERSED", st) == 0,
              "die B STATUS.REVERSED set, its transmit wiring is straight");
    lane_fail_mask(1, 0, mask);
    rpt.check(mask[4] == 1'b1, $sformatf("die B LANE_FAIL 0x%0h without lane 4", mask));
    traffic(n_bursts, "reversed wiring");
  endtask
endclass
