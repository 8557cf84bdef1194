// Scenario "retrain": after training and traffic, one data lane of the A-to-B direction
// (module 0, link lane 5) gets bit 0 stuck at 1, a lane failing while active whose deskew
// marker still passes. Die A requests a retrain (CTRL.RETRAIN_REQ); the retrain's DATATRAIN
// finds the lane, MT_REPAIR adds it to the failed-lane mask and a spare replaces it, and both
// dies return to ACTIVE at full width. Measured: cycles from the request to both dies in
// ACTIVE, printed as 'MEASURED phy_pair retrain_cycles <n>' and checked against the
// specification's target of 4,000 cycles (performance targets, test-length timers). Then
// random data is checked over the repaired lanes both ways.
class tb_pair_test_retrain #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  localparam int unsigned TARGET = 4000;
  localparam int unsigned LANE = 5;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    logic [PL-1:0] exp_mask = '0;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    train(cycles);
    env.check_trained(CFG.MAX_RATE, 1'b0);
    env.traffic(500);
    // The lane fails while the link is idle (data sent over a failing lane would be lost;
    // the adapter's replay, not tested here, recovers that).
    env.ch[0].set_stuck_bit(0, LANE, 0, 1'b1);
    repeat (20) @(posedge env.pif.lclk);
    env.pulse_retrain(0);
    cycles = 0;
    // Leave ACTIVE first, then wait for both dies back in ACTIVE.
    while (env.both_active() && cycles < 1000) begin
      @(posedge env.pif.lclk);
      cycles++;
    end
    env.rpt.check(!env.both_active(), "the link did not leave ACTIVE on CTRL.RETRAIN_REQ");
    begin
      int unsigned more;
      env.wait_active(TRAIN_MAX, more);
      cycles += more + 2;
    end
    $display("MEASURED phy_pair retrain_cycles %0d", cycles);
    env.rpt.check(cycles <= TARGET, $sformatf("retrain took %0d cycles, target %0d", cycles, TARGET
                  ));
    env.check_trained(CFG.MAX_RATE, 1'b0);
    exp_mask[LANE] = 1'b1;
    env.check_lane_fail(1, 0, exp_mask);
    env.check_lane_fail(0, 0, '0);
    env.rpt.check(env.mon[0].visits(dnb_pkg::LT_RETRAIN) == 1 && env.mon[1].visits(
                  dnb_pkg::LT_RETRAIN) == 1, "each die entered RETRAIN once");
    env.rpt.check(env.mon[1].visits(dnb_pkg::LT_MT_REPAIR) >= 1,
                  "die B did not pass through MT_REPAIR");
    env.traffic(2000);
  endtask
endclass
