// Scenario "sbqueue": die A's training receive queue filled to overflow in a training state,
// +q_state=MB_CAL (default) or MT_DATATRAIN. A request of the next substate is held at the head
// of the queue once A has B's request and response of its state and until A reaches that
// substate (link training section, sideband messages and state), so a burst of such requests
// fills the queue.
//  - MB_CAL: die A's PLL relocks slowly (+q_relock cycles, default 900, against 200 for die B),
//    so A stays in MB_CAL after it has taken B's MB_CAL response, while B waits for A's
//    response (its request repeat is due only 1,026 cycles after its request, later than A's
//    relock). The burst is of B's MB_REPAIRCLK request.
//  - MT_DATATRAIN: die A compares +q_words data pattern words (default 1,500; PATTERN_WORDS
//    is per die) against B's 64, so A stays in MT_DATATRAIN after it has taken B's response;
//    B's resend period is set to +q_resend (default 8,000) so that no repeat of B's request
//    reaches A in the window. The burst is of B's MT_LINKSPEED request (info[0] = 1, good, as
//    B's own request will say).
// In that window the test injects on the B to A sideband +q_burst packets (default 8) of that
// request (built by the formats section's rules, check byte included) and, interleaved after
// the first ones, +q_bad packets (default 0) with one info bit flipped (a check error, dropped
// by the receive engine). The first RX_QUEUE_DEPTH (4, sideband section) good ones fill the
// queue and the others are dropped at the full queue, each with the bad-packet event
// (ERR_SB_PACKET and the CNT_SB_ERR increment, sideband section), as is every corrupted one:
// bad packets and queue drops may come in the same link cycle, and each must still count.
// Checked: every packet injected while A was still in the state, exactly
// bad + burst - 4 events and increments counted on A (taken 100 cycles after the last packet),
// then training on to ACTIVE at the highest rate with no TRAINERROR, no substate timeout,
// within RECOVERY_BOUND (1,200) cycles of the fault-free training with the same settings, traffic,
// and at the end of the point the same exact counts over the whole point on A and none on B
// (tb_pair_test_points). The receive queue's handshake checkers must stay quiet. Prints
// 'MEASURED phy_pair sbqueue drops <n> expected <e>' and the extra cycles.
class tb_pair_test_sbqueue #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_points #(CFG);
  // Info bit flipped in a corrupted packet: word 0 bit 20 (info[4]), covered by the check byte.
  localparam int unsigned BAD_BIT = 20;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  function string name();
    return "sbqueue";
  endfunction

  task run();
    string q_state = "MB_CAL";
    int unsigned relock = 900;
    int unsigned words = 1500;
    int unsigned resend_b = 8000;
    int unsigned burst = 8;
    int unsigned bad = 0;
    int unsigned st;
    int unsigned st_next;
    logic [31:0] info;
    int unsigned c;
    int unsigned drops_err;
    int unsigned drops_cnt;
    int unsigned err_pkt0;
    int unsigned cnt0;
    int unsigned expect_drops;
    int unsigned extra;
    int unsigned n_bad;
    bit ok;
    bit in_st;
    int unsigned err0;
    void'($value$plusargs("q_state=%s", q_state));
    void'($value$plusargs("q_relock=%d", relock));
    void'($value$plusargs("q_words=%d", words));
    void'($value$plusargs("q_resend=%d", resend_b));
    void'($value$plusargs("q_burst=%d", burst));
    void'($value$plusargs("q_bad=%d", bad));
    expect_drops = bad + ((burst > spec::RX_QUEUE_DEPTH) ? burst - spec::RX_QUEUE_DEPTH : 0);
    env.err_allowed[dnb_pkg::ERR_SB_PACKET] = 1'b1;
    env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
    info = '0;
    if (q_state == "MB_CAL") begin
      st = spec::ST_MB_CAL;
      st_next = spec::ST_MB_REPAIRCLK;
      env.pll[0].relock_cycles = relock;
    end else if (q_state == "MT_DATATRAIN") begin
      st = spec::ST_MT_DATATRAIN;
      st_next = spec::ST_MT_LINKSPEED;
      info[0] = 1'b1;
      env.pif.ctrl[0].pattern_words = 16'(words);
      env.pif.ctrl[1].resend_period = 16'(resend_b);
    end else begin
      env.rpt.error({"+q_state: ", q_state, " is not MB_CAL or MT_DATATRAIN"});
      summary();
      return;
    end
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    base_train();
    err0 = dnb_dv_pkg::dnb_dv_report::total_errors;
    clear_sb_faults();
    sb_count_check = 1'b1;
    exp_sb_bad = '{expect_drops, 0};
    reset_pair();
    // A takes B's response of the state (the last one, one per link module, for MT_DATATRAIN).
    c = 0;
    while (c < TRAIN_MAX && !(env.mon[0].rx.valid && env.mon[0].rx.ready
           && env.mon[0].rx.msg.mclass == spec::SBC_TRAIN
           && env.mon[0].rx.msg.opcode == spec::opcode(
        st, 1'b1
    ) && (st != spec::ST_MT_DATATRAIN || env.mon[0].rx.msg.info[1:0] == 2'(M - 1)))) begin
      @(posedge env.pif.lclk);
      c++;
    end
    env.rpt.check(c < TRAIN_MAX, $sformatf("die A never took B's %s response", q_state));
    @(posedge env.pif.lclk);
    err_pkt0 = env.errors(0, dnb_pkg::ERR_SB_PACKET);
    cnt0 = env.mon[0].sb_cnt_incr;
    env.rpt.info($sformatf(
                 "die A in %s took B's %s response: %0d %s requests and %0d corrupted injected",
                 env.csr[0].ltsm_state.name(),
                 q_state,
                 burst,
                 spec::st_name(
                     st_next
                 ),
                 bad
                 ));
    // The good requests, each after the first followed by a corrupted one while any are left.
    n_bad = 0;
    for (int unsigned i = 0; i < burst || n_bad < bad; i++) begin
      dnb_fe_pkg::dnb_fe_sb_packet_t p = spec::train_packet(spec::opcode(st_next, 1'b0), info);
      if (i < burst) env.sbl[1].inject.push_back(p);
      if ((i >= 1 || i >= burst) && n_bad < bad) begin
        p.words[0][BAD_BIT] = ~p.words[0][BAD_BIT];
        env.sbl[1].inject.push_back(p);
        n_bad++;
      end
    end
    in_st = 1'b1;
    c = 0;
    while (env.sbl[1].packets_injected < burst + bad && c < 100 * (burst + bad)) begin
      @(posedge env.pif.lclk);
      c++;
      if (int'(env.csr[0].ltsm_state) != st) in_st = 1'b0;
    end
    repeat (100) begin
      @(posedge env.pif.lclk);
      if (int'(env.csr[0].ltsm_state) != st) in_st = 1'b0;
    end
    env.rpt.check(env.sbl[1].packets_injected == burst + bad, $sformatf(
                  "%0d of %0d packets injected", env.sbl[1].packets_injected, burst + bad));
    env.rpt.check(in_st, $sformatf(
                  "die A left %s before the burst was in (scenario not reached)", q_state));
    drops_err = env.errors(0, dnb_pkg::ERR_SB_PACKET) - err_pkt0;
    drops_cnt = env.mon[0].sb_cnt_incr - cnt0;
    $display("MEASURED phy_pair sbqueue %s drops %0d (CNT_SB_ERR %0d) expected %0d", q_state,
             drops_err, drops_cnt, expect_drops);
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
      $display("MEASURED phy_pair sbqueue %s extra_cycles %0d bound %0d", q_state, extra,
               RECOVERY_BOUND);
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
