// Mixed-pair scenario: dies of different parameters (CFG_A, CFG_B: another lane word width, so
// another MAX_RATE, or another module count), random lane skew of 0..MAX_SKEW received words
// on every lane both ways.
// +expect=mismatch (default): what the specification builds (logical PHY section,
// limitations; link training section, MB_PARAM), checked over two training rounds (the dies
// retry after train_timeout), never ACTIVE, no substate timeout:
//  +mismatch_at=param (another module count): MB_PARAM compares the module counts, both dies
//   go from MB_PARAM to TRAINERROR and never further, at least one logs ERR_PARAM_MISMATCH
//   (the cause in ERR_FIRST), each ERR_PARAM_MISMATCH or ERR_TRAIN_FAIL (the partner's
//   TRAINERROR message).
//  +mismatch_at=later (another lane word width, which MB_PARAM does not carry): the dies do
//   not recognise each other's patterns and fail in MB_REPAIRVAL or later, never from
//   MB_PARAM or earlier, with ERR_TRAIN_FAIL on at least one die.
// +expect=train: what the requirements ask (mixed pairs train to the lower rate and width):
// both dies reach ACTIVE with no TRAINERROR at rate min(MAX_RATE_A, MAX_RATE_B), full width,
// then carry 2,000 random chunks each way, checked as byte streams (tb_mixed_scoreboard).
// Prints 'MEASURED phy_mixed train_cycles <n>' (train) or 'MEASURED phy_mixed
// mismatch_cycles <n>' (cycles to the first TRAINERROR of both dies).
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

  tb_phy_mixed_env #(CFG_A, CFG_B) env;

  function new(tb_phy_mixed_env#(CFG_A, CFG_B) e);
    env = e;
  endfunction

  // Each die's trace: only SBINIT, MB_PARAM, TRAINERROR and RESET, every MB_PARAM followed by
  // TRAINERROR (or the end of the trace).
  function bit only_param_fail(dnb_pkg::ltsm_state_e t[$]);
    foreach (t[i]) begin
      if (!(t[i] inside {dnb_pkg::LT_RESET, dnb_pkg::LT_SBINIT, dnb_pkg::LT_MB_PARAM,
                         dnb_pkg::LT_TRAINERROR}))
        return 1'b0;
      if (t[i] == dnb_pkg::LT_MB_PARAM && i + 1 < t.size() && t[i+1] != dnb_pkg::LT_TRAINERROR)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Each die's trace: every TRAINERROR entered from MB_REPAIRVAL or a later training state.
  function bit fail_later(dnb_pkg::ltsm_state_e t[$]);
    foreach (t[i]) begin
      if (t[i] == dnb_pkg::LT_TRAINERROR && (i == 0 || t[i-1] < dnb_pkg::LT_MB_REPAIRVAL))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task run_mismatch();
    int unsigned cycles = 0;
    int unsigned first = 0;
    int mism = env.err_code_by_name("ERR_PARAM_MISMATCH");
    string at = "param";
    void'($value$plusargs("mismatch_at=%s", at));
    env.rpt.check(mism > 0 || at == "later", "dnb_pkg has no ERR_PARAM_MISMATCH");
    if (mism > 0) env.err_allowed[mism] = 1'b1;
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
    env.rpt.check(!env.both_active(), "a mismatched pair reached ACTIVE");
    env.rpt.check(env.mon_a.visits(dnb_pkg::LT_TRAINERROR) >= 2 && env.mon_b.visits(
                  dnb_pkg::LT_TRAINERROR) >= 2, $sformatf(
                  "not two failed rounds in %0d cycles (A:%s | B:%s)",
                  TRAIN_MAX,
                  env.mon_a.trace_str(),
                  env.mon_b.trace_str()
                  ));
    if (at == "later") begin
      env.rpt.check(fail_later(env.mon_a.trace), {
                    "die A failed before MB_REPAIRVAL:", env.mon_a.trace_str()});
      env.rpt.check(fail_later(env.mon_b.trace), {
                    "die B failed before MB_REPAIRVAL:", env.mon_b.trace_str()});
      env.rpt.check(
          env.mon_a.err_count[dnb_pkg::ERR_TRAIN_FAIL] + env.mon_b.err_count[
                    dnb_pkg::ERR_TRAIN_FAIL] >= 1,
          "no die logged ERR_TRAIN_FAIL");
    end else begin
      env.rpt.check(only_param_fail(env.mon_a.trace), {
                    "die A went past MB_PARAM:", env.mon_a.trace_str()});
      env.rpt.check(only_param_fail(env.mon_b.trace), {
                    "die B went past MB_PARAM:", env.mon_b.trace_str()});
      if (mism > 0) begin
        env.rpt.check(env.mon_a.err_count[mism] + env.mon_b.err_count[mism] >= 1,
                      "no die logged ERR_PARAM_MISMATCH");
        env.rpt.check(env.mon_a.err_count[mism] + env.mon_a.err_count[dnb_pkg::ERR_TRAIN_FAIL] >= 1,
                      "die A logged no cause for its TRAINERROR");
        env.rpt.check(env.mon_b.err_count[mism] + env.mon_b.err_count[dnb_pkg::ERR_TRAIN_FAIL] >= 1,
                      "die B logged no cause for its TRAINERROR");
      end
    end
  endtask

  task run_train();
    int unsigned cycles;
    env.start();
    env.wait_active(TRAIN_MAX, cycles);
    $display("MEASURED phy_mixed train_cycles %0d", cycles);
    env.check_trained(LOW_RATE, 1'b0);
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
