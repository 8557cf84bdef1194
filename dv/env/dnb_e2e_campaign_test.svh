// dnb_e2e_campaign_test: one run of the random single-fault campaign (part of dnb_env_pkg;
// the test plan's fault campaign gives its phases, draws and bounds): one fault of the catalog
// (dnb_e2e_fault) at a random time, under random AXI and stream traffic both ways, with random
// CTRL timers and random SoC behaviour that AXI permits, all drawn from the run's seed
// (Verilator's, +seed; or +camp_seed=N, which reseeds). Phases: random SoC knobs; reset and
// training (t_train); TRAIN_TMO 20,000 and random timers per die; a warm-up of V writes, V
// reads and V/4 stream packets per die (t_warm; +bursts=V); the fault phase, the same volume
// with the fault delay cycles in and SoC ready holds of up to HOLD_MAX cycles; V/2 more with
// the loss rules off. The fault phase checks, through the campaign's reference models
// (dnb_e2e_campaign_model: SLVERR and stream losses only inside a loss window), that both dies
// are back in ACTIVE by t_end + R and the traffic drained by t_back + D (R and D: test plan),
// and that a sideband fault hit its message. The log prints the fault, its parameters and
// time, and 'MEASURED top_campaign ...' with recovery and drain times and their bounds.
class dnb_e2e_campaign_test #(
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
  localparam int unsigned TRAIN_TMO = 20000;  // test-length training timeout
  localparam int unsigned LOSS_CYCLES = 1200;  // one lost training message (link training)
  localparam int unsigned HOLD_MAX = 5000;  // longest SoC hold of a ready
  localparam int unsigned SB_TO_LCLK = 6;  // link cycles per sideband cycle, rounded up

  dnb_e2e_fault fault;
  dnb_e2e_campaign_model cm[2];  // cm[0]: A to B, cm[1]: B to A
  int unsigned pft[2];  // PARTIAL_FLIT_TIMEOUT per die
  int unsigned rto[2];  // REPLAY_TIMEOUT
  int unsigned cto[2];  // CREDIT_TIMEOUT
  longint unsigned t_train;
  longint unsigned t_warm;
  longint unsigned t_start;  // the fault (or its operation) started
  longint unsigned t_end;  // the fault ended
  longint unsigned t_back;  // both dies last came back to ACTIVE
  bit phase_on;  // the fault phase runs (monitors and SoC holds)
  bit left_active;
  int unsigned n_drops;
  bit rr_err;  // the remote access ended with an error
  bit op_busy;  // the fault's operation is still making APB accesses

  function new();
    super.new();
    phase_on = 0;
    n_drops = 0;
    left_active = 0;
    rr_err = 0;
    op_busy = 0;
  endfunction

  static function int unsigned log_uniform(int unsigned lo, int unsigned hi);
    int unsigned lo_b = $clog2(lo + 1);
    int unsigned hi_b = $clog2(hi + 1);
    int unsigned b = $urandom_range(hi_b, lo_b);
    int unsigned top = (b >= 32) ? hi : ((1 << b) - 1);
    int unsigned bot = (b == 0) ? 0 : (1 << (b - 1));
    if (top > hi) top = hi;
    if (bot < lo) bot = lo;
    if (bot > top) bot = top;
    return $urandom_range(top, bot);
  endfunction

  function bit both_active();
    for (int d = 0; d < 2; d++) begin
      if (!env.probe[d].link_up || env.probe[d].ltsm_state != dnb_pkg::LT_ACTIVE ||
          env.probe[d].lsm_state != dnb_pkg::LS_ACTIVE) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Random SoC behaviour that AXI permits, per die; IDs 1 to min(OUTSTANDING - 2, 8), the range
  // the campaign's seeds were drawn with.
  function void pick_soc();
    int unsigned ids = outstanding - 2;
    if (ids > 8) ids = 8;
    for (int d = 0; d < 2; d++) begin
      env.mgr_knobs[d].id_count = $urandom_range(ids, 1);
      env.mgr_knobs[d].max_len = $urandom_range(15, 0);
      env.mgr_knobs[d].ready_pct = $urandom_range(100, 30);
      env.mgr_knobs[d].valid_gap_pct = $urandom_range(40, 0);
      env.mgr_knobs[d].w_gap_pct = $urandom_range(30, 0);
      case ($urandom_range(
          2, 0
      ))
        0: env.mgr_knobs[d].r_ready_wait_b = 1;
        1: env.mgr_knobs[d].b_ready_wait_r = 1;
        default: ;
      endcase
      env.sub_knobs[d].ready_pct = $urandom_range(100, 30);
      env.sub_knobs[d].valid_gap_pct = $urandom_range(40, 0);
      env.sub_knobs[d].rsp_delay_max = $urandom_range(64, 0);
      env.sub_knobs[d].r_interleave_pct = $urandom_range(50, 0);
      env.sub_knobs[d].ar_ready_wait_wlast = 1'($urandom_range(1, 0));
      env.src_drv[d].valid_gap_pct = $urandom_range(40, 0);
      env.sink_drv[d].ready_pct = $urandom_range(100, 30);
      rpt.info($sformatf(
               {
                 "SoC of die %s: ids %0d len<=%0d BR ready %0d%% gap %0d%% w gap %0d%% ",
                 "R-waits-B %0b B-waits-R %0b; subordinate ready %0d%% delay<=%0d ",
                 "interleave %0d%% AR-waits-W %0b; stream gap %0d%% ready %0d%%"
               },
               d == 0 ? "A" : "B",
               env.mgr_knobs[d].id_count,
               env.mgr_knobs[d].max_len,
               env.mgr_knobs[d].ready_pct,
               env.mgr_knobs[d].valid_gap_pct,
               env.mgr_knobs[d].w_gap_pct,
               env.mgr_knobs[d].r_ready_wait_b,
               env.mgr_knobs[d].b_ready_wait_r,
               env.sub_knobs[d].ready_pct,
               env.sub_knobs[d].rsp_delay_max,
               env.sub_knobs[d].r_interleave_pct,
               env.sub_knobs[d].ar_ready_wait_wlast,
               env.src_drv[d].valid_gap_pct,
               env.sink_drv[d].ready_pct
               ));
    end
  endfunction

  // The training timeout and the run's timers of die d.
  task set_timers(int unsigned d);
    bit [31:0] v;
    wr(d, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", TRAIN_TMO));
    rd(d, "FLIT_TMR", v);
    v = (v & ~fval("FLIT_TMR", "PARTIAL_FLIT_TIMEOUT", 32'hFF)) |
        fval("FLIT_TMR", "PARTIAL_FLIT_TIMEOUT", pft[d]);
    wr(d, "FLIT_TMR", v);
    rd(d, "ACK_TMR", v);
    v = (v & ~fval("ACK_TMR", "CREDIT_TIMEOUT", 32'hFFFF)) |
        fval("ACK_TMR", "CREDIT_TIMEOUT", cto[d]);
    wr(d, "ACK_TMR", v);
    rd(d, "REPLAY", v);
    v = (v & ~fval("REPLAY", "REPLAY_TIMEOUT", 32'hFFFF)) |
        fval("REPLAY", "REPLAY_TIMEOUT", rto[d]);
    wr(d, "REPLAY", v);
  endtask

  // SoC holds while the fault phase runs: BREADY, RREADY, TREADY or the request readies of
  // one die held low for up to HOLD_MAX cycles at a time, then released.
  task soc_holds();
    while (phase_on) begin
      bit d = 1'($urandom_range(1, 0));
      int unsigned what = $urandom_range(4, 0);
      int unsigned len = $urandom_range(HOLD_MAX, 100);
      wait_lclk($urandom_range(8000, 500));
      if (!phase_on) break;
      case (what)
        0: env.mgr_knobs[d].b_ready_hold = 1;
        1: env.mgr_knobs[d].r_ready_hold = 1;
        2: env.sink_drv[d].ready_pct = 0;
        default: env.sub_drv[d].accept = 0;
      endcase
      wait_lclk(len);
      env.mgr_knobs[d].b_ready_hold = 0;
      env.mgr_knobs[d].r_ready_hold = 0;
      env.sink_drv[d].ready_pct = $urandom_range(100, 30);
      env.sub_drv[d].accept = 1;
    end
  endtask

  // Link drops and the loss windows: a fall of either die's link_up opens the window of both
  // directions; once both links are up again and every request taken before that has been
  // answered, and 64 cycles more, it closes.
  task drop_watch();
    while (phase_on) begin
      int unsigned s_rel  [2];
      int unsigned waited;
      @(posedge ctrl.clk_i);
      if (links_up()) continue;
      n_drops++;
      rpt.info($sformatf("link drop %0d at cycle %0d", n_drops, lcyc));
      cm[0].open_window();
      cm[1].open_window();
      while (!links_up() && phase_on) wait_lclk(1);
      if (!phase_on) break;
      for (int d = 0; d < 2; d++) s_rel[d] = cm[d].serial;
      waited = 0;
      while ((oldest_open(
          cm[0]
      ) < s_rel[0] || oldest_open(
          cm[1]
      ) < s_rel[1]) && links_up() && waited < 400000) begin
        wait_lclk(1);
        waited++;
      end
      if (!links_up()) continue;
      wait_lclk(64);
      if (!links_up()) continue;
      cm[0].close_window();
      cm[1].close_window();
      rpt.info($sformatf("loss window closed at cycle %0d", lcyc));
    end
  endtask

  // The serial of the oldest request still outstanding on the source port ('1 if none).
  static function int unsigned oldest_open(dnb_e2e_campaign_model m);
    int unsigned s = '1;
    foreach (m.wr_open[id])
    foreach (m.wr_open[id][i])
    if (m.wr_open[id][i].serial < s) begin
      s = m.wr_open[id][i].serial;
    end
    foreach (m.rd_open[id])
    foreach (m.rd_open[id][i])
    if (m.rd_open[id][i].serial < s) begin
      s = m.rd_open[id][i].serial;
    end
    return s;
  endfunction

  // Recovery: the last time both dies came back to ACTIVE.
  task active_watch();
    bit was = both_active();
    while (phase_on) begin
      bit now;
      @(posedge ctrl.clk_i);
      now = both_active();
      if (!now) left_active = 1;
      if (now && !was) t_back = lcyc;
      was = now;
    end
  endtask

  // Die d alone in reset for the fault's duration; its SoC models are reset with it.
  task partner_reset(int unsigned d);
    int unsigned waited = 0;
    bit [1:0] rst = 2'b11;
    rst[d] = 1'b0;
    ctrl.die_rst_n <= rst;
    while (env.s_vif[d].rst_ni && waited < 1000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(!env.s_vif[d].rst_ni, "partner reset: the die's AXI port did not enter reset");
    env.sb[d].src_reset();
    env.mgr_drv[d].flush();
    env.src_drv[d].q.delete();
    env.flush_manager(d);
    wait_lclk(fault.duration);
    ctrl.die_rst_n <= 2'b11;
    waited = 0;
    while (!env.apb[d].vif.rst_ni && waited < 10000) begin
      wait_lclk(1);
      waited++;
    end
    set_timers(d);
  endtask

  // The fault's operation: a retrain, a bring-up through L2, or a remote register access.
  task operation();
    int unsigned d = fault.trig_die;
    op_busy = 1;
    case (fault.trigger)
      dnb_e2e_fault::TRIG_RETRAIN: wr(d, "CMD", fval("CMD", "RETRAIN", 1));
      dnb_e2e_fault::TRIG_BRINGUP: begin
        int unsigned waited;
        for (int k = 0; k < 3; k++) begin
          wr(d, "CMD", fval("CMD", "PM_L2", 1));
          waited = 0;
          while (!(env.probe[0].lsm_state == dnb_pkg::LS_L2 &&
                   env.probe[1].lsm_state == dnb_pkg::LS_L2) && waited < 2 * TRAIN_TMO) begin
            wait_lclk(1);
            waited++;
          end
          if (env.probe[0].lsm_state == dnb_pkg::LS_L2 || env.probe[1].lsm_state == dnb_pkg::LS_L2)
            break;
          rpt.info($sformatf("bring-up: L2 not entered (attempt %0d)", k + 1));
        end
        wr(0, "CMD", fval("CMD", "PM_EXIT", 1));
        wr(1, "CMD", fval("CMD", "PM_EXIT", 1));
      end
      dnb_e2e_fault::TRIG_REMOTE: begin
        bit [31:0] rdata;
        remote(fault.rr_die, fault.rr_write, 16'(reg_offset(fault.rr_write ? "LANE_SEL" : "ID")),
               32'd0, rdata, rr_err, 2000);
        rpt.info($sformatf(
                 "remote %s by die %s: error %0b, read 0x%08h",
                 fault.rr_write ? "write" : "read",
                 fault.rr_die == 0 ? "A" : "B",
                 rr_err,
                 rdata
                 ));
        // Without its message hit, the access must succeed.
        rpt.check(!rr_err || fault.sb_hit(sb_cfg),
                  "remote access ended with an error, its message not hit");
        if (!rr_err && !fault.rr_write) begin
          rpt.check(rdata == 32'h444E_4231, $sformatf("remote read of ID gave 0x%08h", rdata));
        end
      end
      default: ;
    endcase
    op_busy = 0;
  endtask

  // Starts the fault (at its delay, or in its LTSM state during its operation) and ends it.
  task inject();
    wait_lclk(fault.delay);
    t_start = lcyc;
    rpt.info($sformatf("FAULT at cycle %0d: %s", lcyc, fault.str()));
    if (fault.is_sideband() || fault.kind == dnb_e2e_fault::RELOCK_DELAY) begin
      fault.apply(lane_cfg, pll_cfg, sb_cfg);
      operation();
    end else if (fault.trigger != dnb_e2e_fault::TRIG_NONE) begin
      int unsigned waited = 0;
      fork
        operation();
      join_none
      while (int'(env.probe[fault.at_die].ltsm_state) != fault.at_state && waited < 4 * TRAIN_TMO)
      begin
        wait_lclk(1);
        waited++;
      end
      rpt.info($sformatf(
               "fault starts at cycle %0d, die %s LTSM %s",
               lcyc,
               fault.at_die == 0 ? "A" : "B",
               env.probe[fault.at_die].ltsm_state.name()
               ));
    end
    if (!fault.is_sideband() && fault.kind != dnb_e2e_fault::RELOCK_DELAY) begin
      if (fault.kind == dnb_e2e_fault::PARTNER_RESET) begin
        // No APB access of the operation may meet the reset (it would never complete).
        int unsigned waited = 0;
        while (op_busy && waited < 4 * TRAIN_TMO) begin
          wait_lclk(1);
          waited++;
        end
        partner_reset(fault.chan);
      end else begin
        fault.apply(lane_cfg, pll_cfg, sb_cfg);
        if (fault.duration != 0) begin
          wait_lclk(fault.duration);
          fault.remove(lane_cfg, pll_cfg, sb_cfg);
        end
      end
    end
    t_end = lcyc;
    rpt.info($sformatf("fault ended at cycle %0d", lcyc));
  endtask

  // Drained with the loss rules: drivers idle, every request answered, nothing expected at a
  // destination but lossable stream beats, which are then forgotten after a settling time.
  function bit drained_lossy();
    for (int d = 0; d < 2; d++) begin
      if (!env.mgr_drv[d].idle() || !env.sub_drv[d].idle() || !env.src_drv[d].idle()) return 0;
      if (cm[d].outstanding() != 0 || cm[d].to_dst() != 0 || cm[d].unexplained() != 0) return 0;
      foreach (cm[d].lossable_q[i]) if (!cm[d].lossable_q[i]) return 0;
    end
    return 1;
  endfunction

  virtual task body();
    longint unsigned t0;
    longint unsigned r_bound;
    longint unsigned d_bound;
    longint unsigned t_quiet;
    int unsigned max_rto;
    int unsigned max_cto;
    int unsigned v = n_bursts;
    int unsigned seed;
    int unsigned word_bits = dnb_cfg_pkg::cfg_by_name(cfg_name).LANE_WORD_BITS;
    int unsigned deskew = dnb_cfg_pkg::cfg_by_name(cfg_name).DESKEW_DEPTH;
    fault = new(num_modules, lanes, phy_lanes, word_bits, deskew);
    // +camp_seed=N draws the run from seed N (a run of its own label); else the run's seed.
    if ($value$plusargs("camp_seed=%d", seed)) void'($urandom(seed));
    else if (!$value$plusargs("seed=%d", seed)) seed = 0;
    rpt.info($sformatf("campaign seed %0d", seed));
    pick_soc();
    t0 = lcyc;
    reset_and_train();
    t_train = lcyc - t0 - 100;
    // The campaign's reference models (the base checks and the loss rules), in place of the
    // environment's, before any traffic.
    for (int d = 0; d < 2; d++) begin
      cm[d] = new(env.sb[d].model.name, DW / 8, rpt);
      env.sb[d].model = cm[d];
      pft[d] = $urandom_range(255, 1);
      rto[d] = log_uniform(256, 65535);
      cto[d] = log_uniform(1, 1023);
      set_timers(d);
      rpt.info($sformatf(
               "die %s: PARTIAL_FLIT_TIMEOUT %0d REPLAY_TIMEOUT %0d CREDIT_TIMEOUT %0d",
               d == 0 ? "A" : "B",
               pft[d],
               rto[d],
               cto[d]
               ));
    end
    max_rto = (rto[0] > rto[1]) ? rto[0] : rto[1];
    max_cto = (cto[0] > cto[1]) ? cto[0] : cto[1];
    // Warm-up: the same volume without a fault.
    t0 = lcyc;
    traffic(v, "warm-up");
    t_warm = lcyc - t0;
    rpt.info($sformatf("training %0d cycles, warm-up traffic %0d cycles", t_train, t_warm));
    // Fault phase.
    fault.pick(32'(t_warm / 2));
    t_back   = lcyc;
    phase_on = 1;
    fork
      soc_holds();
      drop_watch();
      active_watch();
    join_none
    for (int d = 0; d < 2; d++) queue_random(d, v, v, v / 4);
    inject();
    r_bound = 3 * TRAIN_TMO + 3 * t_train + 2 * LOSS_CYCLES + 4 * max_rto + 2 * fault.relock +
        SB_TO_LCLK * fault.hold;
    // A retrain or bring-up first takes the link out of ACTIVE; then it must come back.
    if (fault.trigger inside {dnb_e2e_fault::TRIG_RETRAIN, dnb_e2e_fault::TRIG_BRINGUP}) begin
      while (!left_active && lcyc < t_end + 2 * TRAIN_TMO) wait_lclk(1);
      rpt.check(left_active, "the fault's retrain or bring-up never left ACTIVE");
    end
    while (!both_active() && lcyc < t_end + r_bound) wait_lclk(1);
    // A sideband fault's message: in the operation's exchanges, by now.
    if (fault.is_sideband()) begin
      rpt.check(fault.sb_hit(sb_cfg), $sformatf(
                "the sideband fault never hit its message (%s)", fault.str()));
      fault.remove(lane_cfg, pll_cfg, sb_cfg);
    end
    rpt.check(both_active(), $sformatf(
              "link not back in ACTIVE %0d cycles after the fault ended (LTSM %s/%s, LSM %s/%s)",
              r_bound,
              env.probe[0].ltsm_state.name(),
              env.probe[1].ltsm_state.name(),
              env.probe[0].lsm_state.name(),
              env.probe[1].lsm_state.name()
              ));
    // Drain.
    d_bound = 2 * t_warm + 16 * max_cto + 4 * max_rto + 20000;
    while (!drained_lossy() && lcyc < t_back + d_bound && lcyc < t_end + r_bound + d_bound) begin
      wait_lclk(1);
    end
    t_quiet = lcyc;
    rpt.check(drained_lossy(), $sformatf(
              "traffic not drained %0d cycles after the link came back (%s; %s)",
              d_bound,
              env.sb[0].summary(),
              env.sb[1].summary()
              ));
    if (!drained_lossy()) env.dump();
    phase_on = 0;
    wait_lclk(3000);
    for (int d = 0; d < 2; d++) begin
      int unsigned left = cm[d].purge_lossable();
      rpt.check(left == 0, $sformatf("%s: %0d stream beats never arrived", cm[d].name, left));
      rpt.info(cm[d].loss_summary());
    end
    rpt.check(both_active(), "link not in ACTIVE once the traffic drained");
    rpt.check(
        !left_active || t_back <= t_end + r_bound, $sformatf(
        "link back in ACTIVE %0d cycles after the fault ended, bound %0d", t_back - t_end, r_bound
        ));
    rpt.info($sformatf(
             {
               "recovery: fault at %0d ended at %0d, left ACTIVE %0b, back at %0d (%0d cycles ",
               "after the start, bound %0d after the end), drained at %0d (%0d after, bound ",
               "%0d), link drops %0d"
             },
             t_start,
             t_end,
             left_active,
             t_back,
             t_back - t_start,
             r_bound,
             t_quiet,
             (t_quiet > t_back) ? t_quiet - t_back : 64'd0,
             d_bound,
             n_drops
             ));
    $display("MEASURED top_campaign %s %s recovery_cycles %0d bound %0d drain_cycles %0d bound %0d",
             cfg_name, fault.kind.name(), left_active ? t_back - t_start : 0,
             r_bound + t_end - t_start, (t_quiet > t_back) ? t_quiet - t_back : 64'd0, d_bound);
    // Final phase: no SoC holds, no losses allowed.
    for (int d = 0; d < 2; d++) begin
      env.mgr_knobs[d].b_ready_hold = 0;
      env.mgr_knobs[d].r_ready_hold = 0;
      env.sub_drv[d].accept = 1;
      cm[d].end_losses();
    end
    traffic(v / 2, "after the fault");
    release_stalls();
  endtask
endclass
