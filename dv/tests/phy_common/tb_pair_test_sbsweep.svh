// Scenario "sbsweep": one lost, corrupted or repeated training message per point, swept over
// the substates of one run. For each substate named in +sw_states (names joined by '.';
// default every substate SBINIT .. LINKINIT but MT_REPAIR), each fault of +sw_faults ('drop',
// 'corrupt', 'repeat', joined by '.'; default 'drop.corrupt'), each message type of +sw_types
// ('req', 'rsp'; default both) and each sending die of +sw_dies ('A', 'B'; default both), one
// point trains from reset with the first packet of that opcode sent by that die dropped on the
// sideband, or with one bit of its word 0 flipped (a check error at the receiver), or
// delivered twice (a duplicate, which the link training section calls harmless); with
// MB_REPAIRMB, whose response is one packet per link module, the first of them.
// +sw_repair=1 adds a pattern fault in the first MT_DATATRAIN (one lane of A to B gets bit
// errors), so that the training goes through MT_LINKSPEED, MT_REPAIR and a second MBTRAIN
// loop; MT_REPAIR is then a valid substate to hit. Each point checks (tb_pair_test_points)
// that the pair reaches ACTIVE with no TRAINERROR and no substate timeout, that the packet
// was hit, and that the training took at most recovery_bound() cycles (resend period plus one
// exchange) more than the fault-free training of the run; +sw_resend=R sets both dies'
// TRAIN_RESEND.RESEND_PERIOD (default its reset value, 1,024) and the bound with it; it prints
// 'MEASURED phy_pair sbsweep <point> extra_cycles <n> bound <b>'. Bad packets and stale or
// duplicate messages are allowed; each die's ERR_SB_PACKET events and CNT_SB_ERR increments
// over the point must equal the packets the bench corrupted towards it (1 or 0).
class tb_pair_test_sbsweep #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_points #(CFG);
  bit repair_fault;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
    repair_fault = 1'b0;
  endfunction

  function string name();
    return "sbsweep";
  endfunction

  // Split s at the separator '.'.
  static function void split(string s, ref string parts[$]);
    string cur = "";
    parts.delete();
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] == ".") begin
        if (cur != "") parts.push_back(cur);
        cur = "";
      end else begin
        cur = {cur, s.substr(i, i)};
      end
    end
    if (cur != "") parts.push_back(cur);
  endfunction

  // With +sw_repair: bit errors on link lane 0 of A to B while die B is in its first
  // MT_DATATRAIN of the point (the receiver's compare fails on one lane; a spare replaces it).
  task arm_repair_fault();
    int unsigned id = point_id;
    if (!repair_fault) return;
    fork
      begin
        while (point_id == id && int'(env.csr[1].ltsm_state) != spec::ST_MT_DATATRAIN)
        @(posedge env.pif.lclk);
        if (point_id == id) begin
          env.ch[0].err_lane[0][0] = 1'b1;
          env.ch[0].ber = 0.05;
          while (point_id == id && int'(env.csr[1].ltsm_state) == spec::ST_MT_DATATRAIN)
          @(posedge env.pif.lclk);
          env.ch[0].clear_faults();
        end
      end
    join_none
  endtask

  task point(int unsigned st, bit rsp, string fault, int die);
    string kind = spec::sel(rsp, "rsp", "req");
    string pname = {spec::st_name(st), "_", kind, "_", fault, "_", spec::die_name(die)};
    int unsigned c;
    bit ok;
    int unsigned err0 = dnb_dv_pkg::dnb_dv_report::total_errors;
    int unsigned extra;
    clear_sb_faults();
    // The one corrupted packet is the receiving die's only bad packet of the point (the link
    // model delivers every packet with an idle cycle after it, so it is checked alone).
    sb_count_check = 1'b1;
    exp_sb_bad = '{0, 0};
    if (fault == "corrupt") exp_sb_bad[1-die] = 1;
    env.sbl[die].match = 1'b1;
    env.sbl[die].match_class = spec::SBC_TRAIN;
    env.sbl[die].match_opcode = spec::opcode(st, rsp);
    if (fault == "drop") begin
      env.sbl[die].drop_packets = 1;
    end else if (fault == "repeat") begin
      env.sbl[die].repeat_packets = 1;
    end else begin
      env.sbl[die].corrupt_bit = pick_range(31, 0);
      env.sbl[die].corrupt_packets = 1;
    end
    env.rpt.info($sformatf(
                 "point %s: opcode %h of die %s, %s",
                 pname,
                 spec::opcode(
                     st, rsp
                 ),
                 spec::die_name(
                     die
                 ),
                 fault
                 ));
    reset_pair();
    after_reset();
    // The limit lets a slow recovery be measured; past it the point has hung.
    wait_both_active(t_base + 4 * recovery_bound(), c, ok);
    extra = (c > t_base) ? c - t_base : 0;
    env.rpt.check(
        env.sbl[die].drop_packets == 0 && env.sbl[die].corrupt_packets == 0
                  && env.sbl[die].repeat_packets == 0,
        $sformatf("%s: the packet was never sent (point not reached)", pname));
    if (ok) begin
      $display("MEASURED phy_pair sbsweep %s extra_cycles %0d bound %0d", pname, extra,
               recovery_bound());
      env.rpt.check(extra <= recovery_bound(), $sformatf(
                    "%s: back in ACTIVE %0d cycles later than the fault-free training, bound %0d",
                    pname,
                    extra,
                    recovery_bound()
                    ));
    end
    end_point(pname, ok, err0);
  endtask

  task run();
    string s_states = "";
    string s_faults = "drop.corrupt";
    string s_types = "req.rsp";
    string s_dies = "A.B";
    string states[$];
    string faults[$];
    string types[$];
    string dies[$];
    int unsigned rep = 0;
    int unsigned resend = env.pif.ctrl[0].resend_period;
    for (int unsigned s = spec::ST_SBINIT; s <= spec::ST_LINKINIT; s++) begin
      if (s != spec::ST_MT_REPAIR)
        s_states = {s_states, spec::sel(s_states == "", "", "."), spec::st_name(s)};
    end
    void'($value$plusargs("sw_states=%s", s_states));
    void'($value$plusargs("sw_faults=%s", s_faults));
    void'($value$plusargs("sw_types=%s", s_types));
    void'($value$plusargs("sw_dies=%s", s_dies));
    void'($value$plusargs("sw_repair=%d", rep));
    void'($value$plusargs("sw_resend=%d", resend));
    env.pif.ctrl[0].resend_period = 16'(resend);
    env.pif.ctrl[1].resend_period = 16'(resend);
    repair_fault = (rep != 0);
    split(s_states, states);
    split(s_faults, faults);
    split(s_types, types);
    split(s_dies, dies);
    env.err_allowed[dnb_pkg::ERR_SB_PACKET] = 1'b1;
    env.err_allowed[dnb_pkg::ERR_SB_STALE]  = 1'b1;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    base_train();
    foreach (states[i]) begin
      int st = spec::st_by_name(states[i]);
      if (st < int'(spec::ST_SBINIT) || st > int'(spec::ST_LINKINIT)) begin
        env.rpt.error($sformatf("+sw_states: %s is not a training substate", states[i]));
        continue;
      end
      foreach (faults[f]) begin
        foreach (types[t]) begin
          foreach (dies[d]) begin
            bit good = faults[f] inside {"drop", "corrupt", "repeat"}
                && types[t] inside {"req", "rsp"} && dies[d] inside {"A", "B"};
            env.rpt.check(good, {"bad point ", faults[f], " ", types[t], " ", dies[d]});
            if (good) point(st, types[t] == "rsp", faults[f], (dies[d] == "A") ? 0 : 1);
          end
        end
      end
    end
    summary();
  endtask

  task after_reset();
    arm_repair_fault();
  endtask
endclass
