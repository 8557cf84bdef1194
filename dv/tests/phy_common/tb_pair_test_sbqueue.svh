// Scenario "sbqueue": die A's training receive queue filled to overflow. Die A's PLL relocks
// slowly (+q_relock cycles, default 900, against 200 for die B), so A stays in MB_CAL after it
// has taken B's MB_CAL response, while B waits for A's response (its request repeat is due
// only 1,024 cycles after its request, later than A's relock). In that window the test injects
// on the B to A sideband +q_burst packets (default 8) of B's next request, MB_REPAIRCLK (built
// by the formats section's rules, check byte included): a request of the next substate is held
// at the head of the queue until A reaches that substate (link training section, sideband
// messages and state), so the first RX_QUEUE_DEPTH (4, sideband section) fill the queue and
// the others are dropped at the full queue, each with the bad-packet event (ERR_SB_PACKET and
// the CNT_SB_ERR increment, sideband section). Checked: every packet injected while A was
// still in MB_CAL, exactly burst - 4 drops counted on both (taken 100 cycles after the last
// packet), then training on to ACTIVE at the highest rate with no TRAINERROR, no substate
// timeout, within RECOVERY_BOUND cycles of the fault-free training with the same PLLs, and
// traffic. The receive queue's handshake checkers must stay quiet. Prints
// 'MEASURED phy_pair sbqueue drops <n> expected <e>' and the extra cycles.
class tb_pair_test_sbqueue #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_points #(CFG);
  int unsigned cnt_sb_err;
  int          cnt_idx;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
    cnt_sb_err = 0;
    cnt_idx = -1;
    for (int c = 0; c < dnb_pkg::NUM_CNT; c++) begin
      dnb_pkg::cnt_e v = dnb_pkg::cnt_e'(c);
      if (v.name() == "CNT_SB_ERR") cnt_idx = c;
    end
    env.rpt.check(cnt_idx >= 0, "the design has no counter CNT_SB_ERR");
  endfunction

  function string name();
    return "sbqueue";
  endfunction

  // Counts die A's CNT_SB_ERR increments (the register file's counter, from its pulses).
  task count_sb_err();
    fork
      forever begin
        @(posedge env.pif.lclk);
        if (env.pif.lrst_n && cnt_idx >= 0 && env.csr[0].sb_cnt[cnt_idx]) cnt_sb_err++;
      end
    join_none
  endtask

  task run();
    int unsigned relock = 900;
    int unsigned burst = 8;
    int unsigned c;
    int unsigned drops_err;
    int unsigned drops_cnt;
    int unsigned err_pkt0;
    int unsigned cnt0;
    int unsigned expect_drops;
    int unsigned extra;
    bit ok;
    bit in_cal;
    int unsigned err0;
    void'($value$plusargs("q_relock=%d", relock));
    void'($value$plusargs("q_burst=%d", burst));
    expect_drops = (burst > spec::RX_QUEUE_DEPTH) ? burst - spec::RX_QUEUE_DEPTH : 0;
    env.err_allowed[dnb_pkg::ERR_SB_PACKET] = 1'b1;
    env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
    env.pll[0].relock_cycles = relock;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    count_sb_err();
    base_train();
    err0 = dnb_dv_pkg::dnb_dv_report::total_errors;
    clear_sb_faults();
    reset_pair();
    // A takes B's MB_CAL response.
    c = 0;
    while (c < TRAIN_MAX && !(env.mon[0].rx.valid && env.mon[0].rx.ready
           && env.mon[0].rx.msg.mclass == spec::SBC_TRAIN
           && env.mon[0].rx.msg.opcode == spec::opcode(
        spec::ST_MB_CAL, 1'b1
    ))) begin
      @(posedge env.pif.lclk);
      c++;
    end
    env.rpt.check(c < TRAIN_MAX, "die A never took B's MB_CAL response");
    @(posedge env.pif.lclk);
    err_pkt0 = env.errors(0, dnb_pkg::ERR_SB_PACKET);
    cnt0 = cnt_sb_err;
    env.rpt.info($sformatf(
                 "die A in %s took B's MB_CAL response: %0d MB_REPAIRCLK requests injected",
                 env.csr[0].ltsm_state.name(),
                 burst
                 ));
    for (int unsigned i = 0; i < burst; i++) begin
      env.sbl[1].inject.push_back(spec::train_packet(spec::opcode(spec::ST_MB_REPAIRCLK, 1'b0), '0
                                  ));
    end
    in_cal = 1'b1;
    c = 0;
    while (env.sbl[1].packets_injected < burst && c < 100 * burst) begin
      @(posedge env.pif.lclk);
      c++;
      if (int'(env.csr[0].ltsm_state) != spec::ST_MB_CAL) in_cal = 1'b0;
    end
    repeat (100) begin
      @(posedge env.pif.lclk);
      if (int'(env.csr[0].ltsm_state) != spec::ST_MB_CAL) in_cal = 1'b0;
    end
    env.rpt.check(env.sbl[1].packets_injected == burst, $sformatf(
                  "%0d of %0d packets injected", env.sbl[1].packets_injected, burst));
    env.rpt.check(in_cal, "die A left MB_CAL before the burst was in (scenario not reached)");
    drops_err = env.errors(0, dnb_pkg::ERR_SB_PACKET) - err_pkt0;
    drops_cnt = cnt_sb_err - cnt0;
    $display("MEASURED phy_pair sbqueue drops %0d (CNT_SB_ERR %0d) expected %0d", drops_err,
             drops_cnt, expect_drops);
    env.rpt.check(drops_err == expect_drops, $sformatf(
                  "ERR_SB_PACKET events for the burst: %0d, expected %0d", drops_err, expect_drops
                  ));
    env.rpt.check(drops_cnt == expect_drops, $sformatf(
                  "CNT_SB_ERR increments for the burst: %0d, expected %0d", drops_cnt, expect_drops
                  ));
    wait_both_active(t_base + 4 * RECOVERY_BOUND, c, ok);
    if (ok) begin
      // c counts from the injection; the reference counts from reset.
      c = int'(env.mon[0].cyc);
      extra = (c > t_base) ? c - t_base : 0;
      $display("MEASURED phy_pair sbqueue extra_cycles %0d bound %0d", extra, RECOVERY_BOUND);
      env.rpt.check(extra <= RECOVERY_BOUND, $sformatf(
                    "back in ACTIVE %0d cycles later than the fault-free training, bound %0d",
                    extra,
                    RECOVERY_BOUND
                    ));
    end
    end_point("overflow", ok, err0);
    summary();
  endtask
endclass
