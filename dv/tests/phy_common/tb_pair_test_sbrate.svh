// Scenario "sbrate": a rate step with the partner entering MT_SPEEDIDLE late. In every training
// of the run, while die B is in its first MT_DATATRAIN, every data and spare lane of A to B
// gets bit errors (probability 0.05 per bit), so B's compare fails on more lanes than a spare
// or half width can replace, and MT_LINKSPEED steps the rate down one (link training section);
// the fault ends when B leaves MT_DATATRAIN, so the link trains at the lower rate. In the
// point, the MT_LINKSPEED response of the die that is not late is held on its sideband
// direction for +rt_hold link cycles (default 1,000, below the resend period): the other die
// has both responses and enters MT_SPEEDIDLE at the lower rate first, while the late die
// (+rt_late A or B, default B) stays in MT_LINKSPEED at the old rate until the held response
// arrives. The forwarded clocks are healthy throughout, so neither die may take a clock repair
// (fe.rx_clk_trk stays zero from reset to the end: a clock repair is kept until RESET, link
// training section). Checked: the late die entered the second MT_SPEEDIDLE more than
// relock_time cycles after the other (the scenario), both dies in ACTIVE at the lower rate and
// full width within rt_hold + recovery_bound() cycles of the fault-free training with the same
// rate step, no TRAINERROR, no substate timeout, no clock repair, then traffic. Prints
// 'MEASURED phy_pair sbrate late_<die> late_cycles <n>' and the extra cycles.
class tb_pair_test_sbrate #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_points #(CFG);
  // Link clock cycles per sideband clock cycle (the bench's 500 MHz and 100 MHz clocks): the
  // sideband link model counts its hold in sideband cycles.
  localparam int unsigned SB_RATIO = 5;
  longint unsigned         cyc;
  logic            [M-1:0] trk_seen     [2];
  longint unsigned         speedidle_cyc[2] [$];

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
    cyc = 0;
  endfunction

  function string name();
    return "sbrate";
  endfunction

  function void check_point_trained();
    env.check_trained(CFG.MAX_RATE - 1, 1'b0);
    for (int d = 0; d < 2; d++) begin
      env.rpt.check(
          trk_seen[d] == '0 && env.mon[d].fe.rx_clk_trk == '0, $sformatf(
          "die %0d took a clock repair on a healthy forwarded clock (rx_clk_trk %b)", d, trk_seen[d]
          ));
    end
  endfunction

  // Per training: the bit errors of B's first MT_DATATRAIN; the clock repair bits and the
  // entries to MT_SPEEDIDLE of both dies.
  task after_reset();
    int unsigned id = point_id;
    for (int d = 0; d < 2; d++) begin
      trk_seen[d] = '0;
      speedidle_cyc[d].delete();
    end
    fork
      begin
        bit in_si[2] = '{1'b0, 1'b0};
        while (point_id == id) begin
          @(posedge env.pif.lclk);
          cyc++;
          for (int d = 0; d < 2; d++) begin
            bit si = int'(env.csr[d].ltsm_state) == spec::ST_MT_SPEEDIDLE;
            trk_seen[d] |= env.mon[d].fe.rx_clk_trk;
            if (si && !in_si[d]) speedidle_cyc[d].push_back(cyc);
            in_si[d] = si;
          end
        end
      end
      begin
        while (point_id == id && int'(env.csr[1].ltsm_state) != spec::ST_MT_DATATRAIN)
        @(posedge env.pif.lclk);
        if (point_id == id) begin
          for (int m = 0; m < M; m++) for (int p = 0; p < PL; p++) env.ch[0].err_lane[m][p] = 1'b1;
          env.ch[0].ber = 0.05;
          while (point_id == id && int'(env.csr[1].ltsm_state) == spec::ST_MT_DATATRAIN)
          @(posedge env.pif.lclk);
          env.ch[0].clear_faults();
        end
      end
    join_none
  endtask

  task run();
    int unsigned hold = 1000;
    string late = "B";
    int l;
    int unsigned c;
    int unsigned extra;
    int unsigned bound;
    bit ok;
    int unsigned err0;
    longint signed lag;
    void'($value$plusargs("rt_hold=%d", hold));
    void'($value$plusargs("rt_late=%s", late));
    env.rpt.check(late inside {"A", "B"}, {"bad +rt_late ", late});
    l = (late == "A") ? 0 : 1;
    bound = hold + recovery_bound();
    env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    base_train();
    err0 = dnb_dv_pkg::dnb_dv_report::total_errors;
    clear_sb_faults();
    env.sbl[1-l].match = 1'b1;
    env.sbl[1-l].match_class = spec::SBC_TRAIN;
    env.sbl[1-l].match_opcode = spec::opcode(spec::ST_MT_LINKSPEED, 1'b1);
    env.sbl[1-l].hold_packets = 1;
    env.sbl[1-l].hold_cycles = (hold + SB_RATIO - 1) / SB_RATIO;
    reset_pair();
    after_reset();
    wait_both_active(t_base + 4 * bound, c, ok);
    env.rpt.check(env.sbl[1-l].packets_held == 1, "the MT_LINKSPEED response was not held");
    env.rpt.check(speedidle_cyc[0].size() >= 2 && speedidle_cyc[1].size() >= 2,
                  "no rate step: MT_SPEEDIDLE entered once (scenario not reached)");
    if (speedidle_cyc[0].size() >= 2 && speedidle_cyc[1].size() >= 2) begin
      lag = longint'(speedidle_cyc[l][1]) - longint'(speedidle_cyc[1-l][1]);
      $display("MEASURED phy_pair sbrate late_%s late_cycles %0d", late, lag);
      env.rpt.check(lag > longint'(env.pif.ctrl[l].relock_time), $sformatf(
                    "die %s entered MT_SPEEDIDLE %0d cycles after its partner, not late", late, lag
                    ));
    end
    if (ok) begin
      extra = (c > t_base) ? c - t_base : 0;
      $display("MEASURED phy_pair sbrate late_%s extra_cycles %0d bound %0d", late, extra, bound);
      env.rpt.check(
          extra <= bound, $sformatf(
          "back in ACTIVE %0d cycles later than the fault-free training, bound %0d", extra, bound));
    end
    end_point({"late_", late}, ok, err0);
    summary();
  endtask
endclass
