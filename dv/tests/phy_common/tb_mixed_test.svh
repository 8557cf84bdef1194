// Mixed-pair scenario: dies of different parameters (CFG_A, CFG_B: another lane word width, so
// another MAX_RATE, or another module count), random lane skew of 0..MAX_SKEW received words
// on every lane both ways.
// +expect=train: what the requirements ask (mixed pairs train to the lower rate and width;
// logical PHY section, mixed pairs): both dies reach ACTIVE with no TRAINERROR at rate
// min(MAX_RATE_A, MAX_RATE_B), full width, then carry 2,000 random chunks each way, checked as
// byte streams (tb_mixed_scoreboard); with +half die A offers half width only (CTRL
// half_width_cap) and both train to half width. With +retrain, after the traffic one data lane
// of the A-to-B direction (module 0, link lane 5) gets bit 0 stuck at 1 and die A requests a
// retrain (CTRL.RETRAIN_REQ): both dies return to ACTIVE at the lower rate and full width
// with the lane mapped out on die B's receiver, within the specification's 4,000 cycles for a
// retrain that repairs one lane (performance targets, test-length timers), printed as
// 'MEASURED phy_mixed retrain_cycles <n>', and carry 2,000 more chunks each way.
// +expect=mismatch (default): a mixed pair that cannot link, checked over two training rounds
// (the dies retry after train_timeout): never ACTIVE, every TRAINERROR entered from the
// substate named below and none from a substate timeout, ERR_TRAIN_FAIL as each die's first
// error (ERR_FIRST, registers section) and no ERR_TRAIN_TIMEOUT:
//  +mismatch_at=lanes: SPARES + 1 lanes at each end of die B's receive module 0 stuck at
//   zero, more failed lanes than the spares in the module and in either half window, so no
//   width is left: TRAINERROR from MB_REPAIRMB (the pair got through the valid and lane ID
//   patterns across the two word widths first).
//  +mismatch_at=clock: the forwarded clock and the track clock of module 0, the only module
//   both dies have, dead in both directions: TRAINERROR from MB_REPAIRCLK (a die with more
//   modules must not count its other ones).
// Prints 'MEASURED phy_mixed train_cycles <n>' (train; half_train_cycles with +half) or
// 'MEASURED phy_mixed mismatch_cycles <n>' (cycles to the first TRAINERROR of both dies).
class tb_mixed_test #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_A = dnb_cfg_pkg::DNB_CFG_RFCTL,
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_B = dnb_cfg_pkg::DNB_CFG_RFCTL
);
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG_A);
  localparam int unsigned LOW_RATE = (CFG_A.MAX_RATE < CFG_B.MAX_RATE) ? CFG_A.MAX_RATE :
      CFG_B.MAX_RATE;
  localparam int unsigned SKEW_A = CFG_A.DESKEW_DEPTH / 2 - 1;
  localparam int unsigned SKEW_B = CFG_B.DESKEW_DEPTH / 2 - 1;
  localparam int unsigned TRAIN_MAX = 60000;
  localparam int unsigned RETRAIN_TARGET = 4000;
  localparam int unsigned RETRAIN_LANE = 5;

  tb_phy_mixed_env #(CFG_A, CFG_B) env;

  function new(tb_phy_mixed_env#(CFG_A, CFG_B) e);
    env = e;
  endfunction

  // Each die's trace: every TRAINERROR entered from state `from`.
  function bit fail_from(dnb_pkg::ltsm_state_e t[$], dnb_pkg::ltsm_state_e from);
    foreach (t[i]) begin
      if (t[i] == dnb_pkg::LT_TRAINERROR && (i == 0 || t[i-1] != from)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task run_mismatch();
    int unsigned cycles = 0;
    int unsigned first = 0;
    string at = "lanes";
    dnb_pkg::ltsm_state_e from;
    void'($value$plusargs("mismatch_at=%s", at));
    if (at == "clock") begin
      from = dnb_pkg::LT_MB_REPAIRCLK;
      for (int d = 0; d < 2; d++) begin
        env.ch[d].clk_fail[0] = 1'b1;
        env.ch[d].trk_fail[0] = 1'b1;
      end
    end else begin
      env.rpt.check(at == "lanes", {"unknown +mismatch_at=", at});
      from = dnb_pkg::LT_MB_REPAIRMB;
      // SPARES + 1 lanes at each end: more than the spares in the module and in either half
      // window, while enough lanes work for the lane ID compare to start.
      for (int unsigned i = 0; i <= CFG_B.SPARES; i++) begin
        env.ch[0].stuck_mask[0][i] = '1;
        env.ch[0].stuck_val[0][i] = '0;
        env.ch[0].stuck_mask[0][PL-1-i] = '1;
        env.ch[0].stuck_val[0][PL-1-i] = '0;
      end
    end
    env.err_allowed[dnb_pkg::ERR_TRAIN_FAIL] = 1'b1;
    env.err_allowed[dnb_pkg::ERR_SB_STALE]   = 1'b1;
    env.start();
    while (cycles < TRAIN_MAX && (env.mon_a.visits(
        dnb_pkg::LT_TRAINERROR
    ) < 2 || env.mon_b.visits(
        dnb_pkg::LT_TRAINERROR
    ) < 2)) begin
      @(posedge env.pif.lclk);
      cycles++;
      if (first == 0 && env.mon_a.visits(
              dnb_pkg::LT_TRAINERROR
          ) > 0 && env.mon_b.visits(
              dnb_pkg::LT_TRAINERROR
          ) > 0)
        first = cycles;
      if (env.both_active()) break;
    end
    $display("MEASURED phy_mixed mismatch_cycles %0d", first);
    env.rpt.check(!env.both_active(), "a pair that cannot link reached ACTIVE");
    env.rpt.check(env.mon_a.visits(dnb_pkg::LT_TRAINERROR) >= 2 && env.mon_b.visits(
                  dnb_pkg::LT_TRAINERROR) >= 2, $sformatf(
                  "not two failed rounds in %0d cycles (A:%s | B:%s)",
                  TRAIN_MAX,
                  env.mon_a.trace_str(),
                  env.mon_b.trace_str()
                  ));
    env.rpt.check(env.mon_a.visits(from) >= 2 && env.mon_b.visits(from) >= 2, $sformatf(
                  "%s not reached in both rounds (A:%s | B:%s)",
                  from.name(),
                  env.mon_a.trace_str(),
                  env.mon_b.trace_str()
                  ));
    env.rpt.check(fail_from(env.mon_a.trace, from), {
                  "die A failed elsewhere than ", from.name(), ":", env.mon_a.trace_str()});
    env.rpt.check(fail_from(env.mon_b.trace, from), {
                  "die B failed elsewhere than ", from.name(), ":", env.mon_b.trace_str()});
    env.rpt.check(
        env.mon_a.first_err == dnb_pkg::ERR_TRAIN_FAIL, $sformatf(
        "die A first error %s, expected ERR_TRAIN_FAIL", dnb_pkg::err_code_e'(env.mon_a.first_err)
        ));
    env.rpt.check(
        env.mon_b.first_err == dnb_pkg::ERR_TRAIN_FAIL, $sformatf(
        "die B first error %s, expected ERR_TRAIN_FAIL", dnb_pkg::err_code_e'(env.mon_b.first_err)
        ));
  endtask

  task run_train();
    int unsigned cycles;
    // +half: die A offers half width only, so both train to half width.
    bit half = $test$plusargs("half");
    env.pif.ctrl[0].half_width_cap = half;
    env.start();
    env.wait_active(TRAIN_MAX, cycles);
    if (half) $display("MEASURED phy_mixed half_train_cycles %0d", cycles);
    else $display("MEASURED phy_mixed train_cycles %0d", cycles);
    env.check_trained(LOW_RATE, half);
    env.traffic(2000);
    env.check_trained(LOW_RATE, half);
    check_lane_err();
    if ($test$plusargs("retrain")) run_retrain();
  endtask

  // LANE_ERR of every lane of both dies after the traffic: 0 (registers section: a clean lane
  // reads 0 after training, and in data mode it counts valid framing errors only; the channel
  // here has skew and no bit error). The 16-bit receiver of an 8-bit partner (narrow mode)
  // checks the valid lane per byte: a data byte next to an idle byte, which the traffic's gaps
  // give, is legal and must not count. The readout shows a new LANE_SEL 3 cycles after it.
  task check_lane_err();
    int unsigned bad = 0;
    for (int d = 0; d < 2; d++) begin
      int unsigned n = (d == 0) ? CFG_A.NUM_MODULES * PL : CFG_B.NUM_MODULES * PL;
      for (int unsigned l = 0; l < n; l++) begin
        logic [15:0] v;
        env.pif.ctrl[d].lane_sel = 8'(l);
        repeat (4) @(posedge env.pif.lclk);
        v = (d == 0) ? env.csr_a.phy_lane_err : env.csr_b.phy_lane_err;
        if (v != '0) begin
          bad++;
          env.rpt.error($sformatf(
                        "die %s lane %0d: LANE_ERR %0d after clean traffic, expected 0",
                        (d == 0) ? "A" : "B",
                        l,
                        v
                        ));
        end
      end
      env.pif.ctrl[d].lane_sel = '0;
    end
    $display("MEASURED phy_mixed lane_err_nonzero %0d", bad);
  endtask

  // A lane fails while the link is idle; die A asks for a retrain, which repairs it.
  task run_retrain();
    int unsigned cycles = 0;
    int unsigned more;
    logic [PL-1:0] exp_mask = '0;
    env.ch[0].set_stuck_bit(0, RETRAIN_LANE, 0, 1'b1);
    repeat (20) @(posedge env.pif.lclk);
    env.pulse_retrain(0);
    while (env.both_active() && cycles < 1000) begin
      @(posedge env.pif.lclk);
      cycles++;
    end
    env.rpt.check(!env.both_active(), "the link did not leave ACTIVE on CTRL.RETRAIN_REQ");
    env.wait_active(TRAIN_MAX, more);
    cycles += more + 2;
    $display("MEASURED phy_mixed retrain_cycles %0d", cycles);
    env.rpt.check(cycles <= RETRAIN_TARGET, $sformatf(
                  "retrain took %0d cycles, target %0d", cycles, RETRAIN_TARGET));
    env.check_trained(LOW_RATE, 1'b0);
    exp_mask[RETRAIN_LANE] = 1'b1;
    env.rpt.check(env.csr_b.ltsm_lane_fail[0] == exp_mask && env.csr_a.ltsm_lane_fail[0] == '0,
                  $sformatf(
                  "lane fail masks after the retrain: die B %h, die A %h, expected %h and 0",
                  env.csr_b.ltsm_lane_fail[0],
                  env.csr_a.ltsm_lane_fail[0],
                  exp_mask
                  ));
    env.rpt.check(env.mon_a.visits(dnb_pkg::LT_RETRAIN) == 1 && env.mon_b.visits(dnb_pkg::LT_RETRAIN
                  ) == 1, "each die entered RETRAIN once");
    env.traffic(2000);
    env.check_trained(LOW_RATE, 1'b0);
  endtask

  task run();
    string expect_s = "mismatch";
    void'($value$plusargs("expect=%s", expect_s));
    env.ch[0].random_skew(CFG_B.NUM_MODULES, PL, SKEW_B);
    env.ch[1].random_skew(CFG_A.NUM_MODULES, PL, SKEW_A);
    if (expect_s == "train") run_train();
    else run_mismatch();
  endtask
endclass
