// Base of the sideband recovery scenarios that run several points in one simulation (sbsweep,
// sbrestart, sbqueue, sbrate): each point resets both dies and the sideband link models,
// trains from RESET with its own fault, and is checked on its own: both dies in ACTIVE within
// its wait limit with no TRAINERROR and no substate timeout, the highest rate at full width,
// no error event outside env.err_allowed, then 100 random chunks each way checked
// lane-accurately. Every wait of a point is bounded (point_limit cycles); a point that does
// not reach ACTIVE in time fails and the next point starts from reset, so one hung point does
// not hide the others. base_train() measures the fault-free training of the run's channel (the
// reference for the extra cycles a fault costs). Each point prints
// 'POINT <name> PASS|FAIL' with the errors it added; the test fails if any point failed.
virtual class tb_pair_test_points #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  typedef tb_pair_sb_spec spec;
  // Extra cycles a lost or corrupted training message may cost at the reset value of the
  // resend period: the resend period plus one exchange, 1,200 link cycles (link training
  // section, lost and corrupted messages); recovery_bound() gives it for the period set.
  localparam int unsigned RECOVERY_BOUND = spec::LOSS_CYCLES;
  localparam int unsigned POINT_CHUNKS = 100;

  bit          started;
  int unsigned points;
  int unsigned points_failed;
  string       failed_names   [$];
  int unsigned point_id;
  int unsigned t_base;
  // Bad-packet events (ERR_SB_PACKET) and CNT_SB_ERR increments each die must show in a point,
  // from the bench's own count of what it corrupted or made the receive queue drop; checked
  // exactly at the end of the point when sb_count_check is set.
  bit          sb_count_check;
  int unsigned exp_sb_bad     [2];

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
    started = 1'b0;
    points = 0;
    points_failed = 0;
    point_id = 0;
    t_base = 0;
    sb_count_check = 1'b0;
    exp_sb_bad = '{0, 0};
    void'(spec::check_names(env.rpt));
  endfunction

  // The bound for the resend period both dies use (the larger of the two).
  function int unsigned recovery_bound();
    int unsigned r = env.pif.ctrl[0].resend_period;
    if (env.pif.ctrl[1].resend_period > r) r = env.pif.ctrl[1].resend_period;
    return r + spec::LOSS_EXTRA;
  endfunction

  // Clear the sideband link models' faults (the models keep their configuration handles).
  function void clear_sb_faults();
    for (int d = 0; d < 2; d++) begin
      env.sbl[d].stall = 1'b0;
      env.sbl[d].drop_packets = 0;
      env.sbl[d].corrupt_packets = 0;
      env.sbl[d].repeat_packets = 0;
      env.sbl[d].hold_packets = 0;
      env.sbl[d].hold_cycles = 0;
      env.sbl[d].match = 1'b0;
      env.sbl[d].record = 1'b0;
      env.sbl[d].inject.delete();
      env.sbl[d].sent.delete();
    end
  endfunction

  // Reset both dies and the device models (16 sideband cycles) and release them; the first
  // call starts the environment. Monitors are cleared for the new point.
  task reset_pair();
    point_id++;
    if (!started) begin
      started = 1'b1;
      env.start();
      return;
    end
    env.pif.lrst_n = 1'b0;
    env.pif.sbrst_n = 1'b0;
    env.pif.die_rst_n[0] = 1'b1;
    env.pif.die_rst_n[1] = 1'b1;
    repeat (16) @(posedge env.pif.sbclk);
    @(negedge env.pif.lclk);
    env.mon[0].clear();
    env.mon[1].clear();
    env.pif.lrst_n  = 1'b1;
    env.pif.sbrst_n = 1'b1;
  endtask

  function bit any_trainerror();
    return env.csr[0].ltsm_state == dnb_pkg::LT_TRAINERROR
        || env.csr[1].ltsm_state == dnb_pkg::LT_TRAINERROR;
  endfunction

  // Wait (at most max_cycles, and not past a TRAINERROR of either die) until both dies are in
  // ACTIVE; ok tells whether they got there.
  task wait_both_active(int unsigned max_cycles, output int unsigned cycles, output bit ok);
    cycles = 0;
    ok = 1'b0;
    while (cycles < max_cycles) begin
      if (env.both_active()) begin
        ok = 1'b1;
        return;
      end
      if (any_trainerror()) return;
      @(posedge env.pif.lclk);
      cycles++;
    end
  endtask

  // Wait (at most max_cycles) until die d is in state s; ok tells whether it got there.
  task wait_state(int d, int unsigned s, int unsigned max_cycles, output bit ok);
    int unsigned c = 0;
    ok = 1'b0;
    while (c < max_cycles) begin
      if (int'(env.csr[d].ltsm_state) == int'(s)) begin
        ok = 1'b1;
        return;
      end
      @(posedge env.pif.lclk);
      c++;
    end
  endtask

  // Fault-free training of this run's settings: the reference time of the points.
  task base_train();
    int unsigned c;
    bit ok;
    int unsigned err0 = dnb_dv_pkg::dnb_dv_report::total_errors;
    clear_sb_faults();
    reset_pair();
    after_reset();
    wait_both_active(TRAIN_MAX, c, ok);
    t_base = c;
    env.rpt.check(ok, $sformatf(
                  "fault-free training: not both ACTIVE in %0d cycles (A:%s | B:%s)",
                  c,
                  env.mon[0].trace_str(),
                  env.mon[1].trace_str()
                  ));
    end_point("base", ok, err0);
    $display("MEASURED phy_pair %s base_train_cycles %0d", name(), t_base);
  endtask

  // Checks at the end of every point that reached ACTIVE, then the point's verdict.
  task end_point(string pname, bit reached, int unsigned err0);
    int unsigned e;
    if (reached) begin
      env.check_no_trainerror();
      for (int d = 0; d < 2; d++) begin
        env.rpt.check(env.errors(d, dnb_pkg::ERR_TRAIN_TIMEOUT) == 0, $sformatf(
                      "%s: die %0d substate timeout", pname, d));
        for (int c = 1; c < dnb_pkg::NUM_ERR; c++) begin
          if (!env.err_allowed[c]) begin
            env.rpt.check(env.mon[d].err_count[c] == 0, $sformatf(
                          "%s: die %0d: %0d unexpected error events %s",
                          pname,
                          d,
                          env.mon[d].err_count[c],
                          dnb_pkg::err_code_e'(c)
                          ));
          end
        end
      end
      check_point_trained();
      env.traffic(POINT_CHUNKS, 20000);
      if (sb_count_check) begin
        for (int d = 0; d < 2; d++) begin
          env.rpt.check(
              env.mon[d].err_count[dnb_pkg::ERR_SB_PACKET] == exp_sb_bad[d]
                        && env.mon[d].sb_cnt_incr == exp_sb_bad[d],
              $sformatf(
              "%s: die %0d: %0d ERR_SB_PACKET events and %0d CNT_SB_ERR increments, %s %0d",
              pname,
              d,
              env.mon[d].err_count[dnb_pkg::ERR_SB_PACKET],
              env.mon[d].sb_cnt_incr,
              "bad packets and drops made by the bench",
              exp_sb_bad[d]
              ));
        end
      end
    end else begin
      env.rpt.error($sformatf(
                    "%s: not both ACTIVE: A %s, B %s (A:%s | B:%s)",
                    pname,
                    env.csr[0].ltsm_state.name(),
                    env.csr[1].ltsm_state.name(),
                    env.mon[0].trace_str(),
                    env.mon[1].trace_str()
                    ));
    end
    e = dnb_dv_pkg::dnb_dv_report::total_errors - err0;
    points++;
    if (e > 0) begin
      points_failed++;
      failed_names.push_back(pname);
    end
    $display("POINT %s %s (%0d errors)", pname, spec::sel(e == 0, "PASS", "FAIL"), e);
  endtask

  // Faults a scenario arms for every training of the run (the reference one included), once
  // the pair has been reset.
  virtual task after_reset();
  endtask

  // The rate and width every point trains to (a scenario with a rate step overrides it).
  virtual function void check_point_trained();
    env.check_trained(CFG.MAX_RATE, 1'b0);
  endfunction

  // Name of the scenario in MEASURED lines.
  pure virtual function string name();

  // Summary line of the run.
  function void summary();
    string f = "";
    foreach (failed_names[i]) f = {f, " ", failed_names[i]};
    $display("POINTS %s: %0d run, %0d failed%s%s", name(), points, points_failed, spec::sel(
             points_failed > 0, ":", ""), f);
    env.rpt.check(points > 0, "no point ran");
  endfunction
endclass
