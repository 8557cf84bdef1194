// Scenario "sbrestart": the partner restarts during the training. For each state named in
// +rs_states (names separated by '.', default every substate SBINIT .. LINKINIT but MT_REPAIR,
// and ACTIVE) and each restarting die in +rs_dies ('B': die B restarts while die A is in the
// state, 'A': the other way round, 'A.B' both; default 'B'), one point trains from reset, waits
// until the other die enters the state (ACTIVE: both dies in ACTIVE), then resets the
// restarting die alone (both its clock domains, 16 sideband cycles; with +rs_link=N its link
// clock domain alone, N link cycles, which may be shorter than a sideband cycle: the sideband
// controller resets both its sides for it, integration section). The restarted die trains
// from RESET and sends its SBINIT request; the other die must take it as the partner's restart
// (link training section: an SBINIT request in any state but RESET, TRAINERROR, SBINIT and L2
// sends the LTSM to RESET, and it answers the remembered request in SBINIT; a repeated SBINIT
// request in SBINIT sends the response again). Checked per point: both dies in ACTIVE within
// one fault-free training plus spec::RESTART_CYCLES of the restarting die's release (link
// training section: at most one resend period and two SBINIT exchanges more than a training), no
// TRAINERROR, no substate timeout, then traffic. Stale messages of the abandoned session, bad
// packets (a packet cut by the reset) and ERR_PHY_LINK (the restarting die's rate drops, and
// with it the other die's forwarded-clock lock) are allowed. Prints
// 'MEASURED phy_pair sbrestart <point> cycles <n> bound <b>'.
class tb_pair_test_sbrestart #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_points #(CFG);
  int unsigned link_cycles;  // +rs_link: link-domain reset alone of this many cycles (0: both)

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  function string name();
    return "sbrestart";
  endfunction

  task point(int unsigned st, int r);
    string pname = $sformatf("%s_restart_%s", spec::st_name(st), spec::die_name(r));
    int unsigned c;
    int unsigned bound = t_base + spec::RESTART_CYCLES;
    bit ok;
    int unsigned err0 = dnb_dv_pkg::dnb_dv_report::total_errors;
    int o = 1 - r;
    clear_sb_faults();
    reset_pair();
    if (st == spec::ST_ACTIVE) begin
      wait_both_active(TRAIN_MAX, c, ok);
      repeat (50) @(posedge env.pif.lclk);
    end else begin
      wait_state(o, st, TRAIN_MAX, ok);
    end
    env.rpt.check(ok, $sformatf(
                  "%s: die %s never reached %s (point not reached)",
                  pname,
                  spec::die_name(
                      o
                  ),
                  spec::st_name(
                      st
                  )
                  ));
    if (ok) begin
      env.rpt.info($sformatf("point %s: die %s restarts", pname, spec::die_name(r)));
      @(negedge env.pif.lclk);
      if (link_cycles != 0) begin
        env.pif.die_lrst_n[r] = 1'b0;
        repeat (link_cycles) @(negedge env.pif.lclk);
        env.pif.die_lrst_n[r] = 1'b1;
      end else begin
        env.pif.die_rst_n[r] = 1'b0;
        repeat (16) @(posedge env.pif.sbclk);
        @(negedge env.pif.lclk);
        env.pif.die_rst_n[r] = 1'b1;
      end
      wait_both_active(bound + 3 * recovery_bound(), c, ok);
      env.rpt.check(env.mon[r].visits(dnb_pkg::LT_RESET) >= 1, $sformatf(
                    "%s: die %s did not restart", pname, spec::die_name(r)));
      if (ok) begin
        $display("MEASURED phy_pair sbrestart %s cycles %0d bound %0d", pname, c, bound);
        env.rpt.check(c <= bound, $sformatf(
                      {
                        "%s: both ACTIVE %0d cycles after the restart, ",
                        "bound %0d (training %0d + %0d)"
                      },
                      pname,
                      c,
                      bound,
                      t_base,
                      spec::RESTART_CYCLES
                      ));
      end
    end
    end_point(pname, ok, err0);
  endtask

  task run();
    string s_states = "";
    string s_dies = "B";
    string states[$];
    string dies[$];
    int phy_link = env.err_code_by_name("ERR_PHY_LINK");
    for (int unsigned s = spec::ST_SBINIT; s <= spec::ST_ACTIVE; s++) begin
      if (s != spec::ST_MT_REPAIR)
        s_states = {s_states, spec::sel(s_states == "", "", "."), spec::st_name(s)};
    end
    void'($value$plusargs("rs_states=%s", s_states));
    void'($value$plusargs("rs_dies=%s", s_dies));
    if (!$value$plusargs("rs_link=%d", link_cycles)) link_cycles = 0;
    tb_pair_test_sbsweep#(CFG)::split(s_states, states);
    tb_pair_test_sbsweep#(CFG)::split(s_dies, dies);
    env.err_allowed[dnb_pkg::ERR_SB_PACKET] = 1'b1;
    env.err_allowed[dnb_pkg::ERR_SB_STALE]  = 1'b1;
    if (phy_link > 0) env.err_allowed[phy_link] = 1'b1;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    base_train();
    foreach (states[i]) begin
      int st = spec::st_by_name(states[i]);
      if (st < int'(spec::ST_SBINIT) || st > int'(spec::ST_ACTIVE)) begin
        env.rpt.error($sformatf("+rs_states: %s is not a state from SBINIT to ACTIVE", states[i]));
        continue;
      end
      foreach (dies[d]) begin
        env.rpt.check(dies[d] inside {"A", "B"}, $sformatf("bad die %s", dies[d]));
        point(st, (dies[d] == "A") ? 0 : 1);
      end
    end
    summary();
  endtask
endclass
