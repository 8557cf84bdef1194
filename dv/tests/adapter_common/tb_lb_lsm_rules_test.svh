// Link state manager scenarios of the adapter hang tests, one per run (+hang=NAME), on the
// bring-up, drain and final checks of tb_lb_hang_test, with the checks of tb_lb_lsm_monitor on
// every cycle from reset (no flit before the partner's LM_ACTIVE_RSP, no PM answer without a
// request); each ends with traffic both ways and a drain:
//  rsp_late  die 1's LM_ACTIVE_RSP reaches die 0 HOLD cycles late (the sideband loopback holds
//            it): die 0 enters LS_ACTIVE and raises link_up on its own response, then must
//            wait with its transmit path in reset (adapter section, link state manager: the
//            transmit path stays in reset until the partner's LM_ACTIVE_RSP has arrived)
//            while its FDI offers items, for at least HOLD/2 cycles;
//  pm_alone  PM entries asked by one die only: die 0 asks for L1, then (after the exit) die 1
//            for L2. The asking die sends one LM_PM_REQ and no LM_PM_ACK (it received no
//            request), its partner one LM_PM_ACK and no LM_PM_REQ; both reach the level, no
//            ERR_PM_NAK; then PM exit (L1: a retrain, link_up kept; L2: a full bring-up).
//  pm_deny, pm_ack_lost, pm_l2_in_l1: the PM rules of the adapter section (PM refused by
//            control, PHY entry time-out, local PM requests outside LS_ACTIVE), with
//            TRAIN_TIMEOUT 2,000 and the RDI model's PHYs entering L1 or L2 only when both dies
//            ask; each is described at its task below.
// Exact count (rsp_late, after the final drain, at a moment when neither die has sent an RDI
// chunk or counted a flit for QUIET cycles): each die's CNT_FLIT_TX events from reset equal the
// flits (DATA, CTRL and IDLE) that the RDI channel's framing model, following the chunks from
// reset, saw the die send (registers section: CNT_FLIT_TX counts the flits sent).
class tb_lb_lsm_rules_test;
  localparam int unsigned HOLD = 400;
  localparam int unsigned QUIET = 40;

  tb_lb_hang_test           t;
  tb_lb_hang_env            henv;
  tb_lb_lsm_monitor         mon;
  dnb_dv_pkg::dnb_dv_report rpt;
  string                    hang;
  string                    name;

  function new(tb_lb_hang_test test, tb_lb_hang_env e);
    t = test;
    henv = e;
    rpt = e.rpt;
    name = test.name;
    if (!$value$plusargs("hang=%s", hang)) hang = "";
    mon = new({name, " lsm"}, e.vif[0], e.vif[1], rpt);
  endfunction

  // The scenarios of this class (the bench runs tb_lb_hang_test's own otherwise).
  static function bit handles(string h);
    return h inside {"rsp_late", "pm_alone", "pm_deny", "pm_ack_lost", "pm_l2_in_l1"};
  endfunction

  task automatic sc_rsp_late();
    int unsigned n;
    henv.sbl[1].hold_op = dnb_pkg::LM_ACTIVE_RSP;
    henv.sbl[1].hold_cycles = HOLD;
    // Die 0 offers FDI items as soon as its link_up is high (the driver offers only then).
    fork
      begin
        while (henv.vif[0].link_up !== 1'b1) @(posedge henv.vif[0].clk);
        t.set_traffic(0, 50, 50, 50, 30);
      end
    join_none
    // The channels' framing models follow the flits from reset (bring_up keeps them).
    for (int d = 0; d < 2; d++) henv.ch[d].set_flit_bytes(t.fmt_flit_bytes());
    t.bring_up();
    n = 0;
    while (!mon.rsp_in[0] && n < HOLD + 2000) begin
      t.cycles(1);
      n++;
    end
    rpt.check(mon.rsp_in[0], $sformatf("%s: rsp_late: die 0 never took die 1's LM_ACTIVE_RSP", name
              ));
    rpt.check(
        henv.sbl[1].n_held_op >= 1 && mon.wait_up[0] >= HOLD / 2 && mon.wait_offer[0] >= HOLD / 2,
        $sformatf(
        "%s: rsp_late: %0d responses held; die 0 up %0d cycles (%0d with an FDI %s %0d",
        name,
        henv.sbl[1].n_held_op,
        mon.wait_up[0],
        mon.wait_offer[0],
        "offer) before the partner's LM_ACTIVE_RSP, want at least",
        HOLD / 2
        ));
    $display("MEASURED adapter_hang %s_rsp_late_wait_cycles %0d (die 0 link_up to die 1's %s",
             name, mon.wait_up[0], "LM_ACTIVE_RSP taken)");
    henv.sbl[1].hold_cycles = 0;
  endtask

  // Die a asks for level lvl (1 L1, 2 L2) alone on an idle link; both must reach it.
  task automatic pm_one(int a, int unsigned lvl);
    int unsigned         n;
    int unsigned         req0 [2];
    int unsigned         ack0 [2];
    int unsigned         nak0 [2];
    int unsigned         l1r0 [2];
    int unsigned         l2r0 [2];
    dnb_pkg::lsm_state_e st;
    string               what;
    what = $sformatf("pm_alone: die %0d asks for L%0d", a, lvl);
    st   = (lvl == 1) ? dnb_pkg::LS_L1 : dnb_pkg::LS_L2;
    for (int d = 0; d < 2; d++) t.set_traffic(d, 30, 30, 30, 30);
    t.cycles(200);
    for (int d = 0; d < 2; d++) henv.drv[d].enabled = 1'b0;
    t.wait_idle(what);
    for (int d = 0; d < 2; d++) begin
      req0[d] = henv.sbl[d].n_op[dnb_pkg::LM_PM_REQ];
      ack0[d] = henv.sbl[d].n_op[dnb_pkg::LM_PM_ACK];
      nak0[d] = henv.n_err[d][dnb_pkg::ERR_PM_NAK];
      l1r0[d] = henv.pltsm.n_l1_req[d];
      l2r0[d] = henv.pltsm.n_l2_req[d];
    end
    if (lvl == 2) henv.allow_drop = 1'b1;
    t.pulse_pm(a, 2'(lvl));
    t.cycles(1);
    t.restore_ctrl();
    n = 0;
    while (!(henv.vif[0].lsm_state == st && henv.vif[1].lsm_state == st) && n < 6000) begin
      t.cycles(1);
      n++;
    end
    for (int d = 0; d < 2; d++) begin
      rpt.check(henv.vif[d].lsm_state == st, $sformatf(
                "%s: die %0d in %s %0d cycles after the request, expected %s",
                what,
                d,
                henv.vif[d].lsm_state.name(),
                n,
                st.name()
                ));
      rpt.check(
          henv.sbl[d].n_op[dnb_pkg::LM_PM_REQ] - req0[d] == ((d == a) ? 1 : 0) &&
                henv.sbl[d].n_op[dnb_pkg::LM_PM_ACK] - ack0[d] == ((d == a) ? 0 : 1),
          $sformatf(
          "%s: die %0d sent %0d LM_PM_REQ and %0d LM_PM_ACK, expected %0d and %0d",
          what,
          d,
          henv.sbl[d].n_op[dnb_pkg::LM_PM_REQ] - req0[d],
          henv.sbl[d].n_op[dnb_pkg::LM_PM_ACK] - ack0[d],
          (d == a) ? 1 : 0,
          (d == a) ? 0 : 1
          ));
      rpt.check(henv.n_err[d][dnb_pkg::ERR_PM_NAK] == nak0[d], $sformatf(
                "%s: die %0d logged ERR_PM_NAK", what, d));
      rpt.check(
          (lvl == 1) ? (henv.pltsm.n_l1_req[d] > l1r0[d] && henv.pltsm.n_l2_req[d] == l2r0[d])
                : (henv.pltsm.n_l2_req[d] > l2r0[d] && henv.pltsm.n_l1_req[d] == l1r0[d]),
          $sformatf(
          "%s: die %0d requested L1 %0d and L2 %0d times on the RDI",
          what,
          d,
          henv.pltsm.n_l1_req[d] - l1r0[d],
          henv.pltsm.n_l2_req[d] - l2r0[d]
          ));
    end
    $display("MEASURED adapter_hang %s_pm_alone_l%0d_cycles %0d (die %0d's CTRL.PM_REQ to %s)",
             name, lvl, n, a, "both in the level");
    t.pm_exit_all(lvl == 2, what);
    henv.allow_drop = 1'b0;
  endtask

  task automatic sc_pm_alone();
    for (int d = 0; d < 2; d++) henv.sbl[d].pm_ok = 1'b1;
    t.bring_up();
    pm_one(0, 1);
    pm_one(1, 2);
  endtask

  // After the final drain: CNT_FLIT_TX from reset against the flits seen on the RDI.
  task automatic exact_count();
    int unsigned seen;
    int unsigned n;
    n = 0;
    while (!(mon.quiet[0] >= QUIET && mon.quiet[1] >= QUIET) && n < 4000) begin
      t.cycles(1);
      n++;
    end
    for (int d = 0; d < 2; d++) begin
      seen = henv.ch[d].n_flits_seen[dnb_pkg::FK_DATA] + henv.ch[d].n_flits_seen[dnb_pkg::FK_CTRL]
          + henv.ch[d].n_flits_seen[dnb_pkg::FK_IDLE];
      rpt.check(mon.quiet[d] >= QUIET, $sformatf(
                "%s: die %0d never quiet on the RDI for %0d cycles", name, d, QUIET));
      rpt.check(mon.n_flit_tx[d] == seen && seen != 0, $sformatf(
                "%s: die %0d counted %0d flits sent (CNT_FLIT_TX) from reset, sent %0d on the RDI",
                name,
                d,
                mon.n_flit_tx[d],
                seen
                ));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // PM rules of the adapter section (PM refused by control, PHY entry time-out, local PM
  // requests outside LS_ACTIVE). Control values: tb_lb_test's, with TRAIN_TIMEOUT tt_ctrl and
  // PM_DENY deny[d]; req is the CTRL.PM_REQ pulse of this cycle (0: none).
  int unsigned tt_ctrl    = 2000;
  bit          deny   [2] = '{1'b0, 1'b0};

  function void drive_ctrl(int d, logic [1:0] req, bit exit_pm = 1'b0);
    dnb_pkg::dnb_ctrl_t c;
    c = t.ctrl_value(d);
    c.train_timeout = 24'(tt_ctrl);
    c.pm_deny = deny[d];
    c.pm_req = req;
    c.pm_exit = exit_pm;
    henv.vif[d].ctrl <= c;
  endfunction

  // One cycle of CTRL.PM_REQ = req on die d (CTRL.PM_EXIT with exit_pm), then the plain values.
  task automatic ask(int d, logic [1:0] req, bit exit_pm = 1'b0);
    drive_ctrl(d, req, exit_pm);
    t.cycles(1);
    drive_ctrl(d, 2'd0);
  endtask

  task automatic idle_link(string what);
    for (int d = 0; d < 2; d++) t.set_traffic(d, 30, 30, 30, 30);
    t.cycles(200);
    for (int d = 0; d < 2; d++) henv.drv[d].enabled = 1'b0;
    t.wait_idle(what);
  endtask

  // Waits (at most lim cycles) until both dies are in state st; returns the cycles waited.
  task automatic wait_both(dnb_pkg::lsm_state_e st, int unsigned lim, output int unsigned n);
    n = 0;
    while (!(henv.vif[0].lsm_state == st && henv.vif[1].lsm_state == st) && n < lim) begin
      t.cycles(1);
      n++;
    end
  endtask

  task automatic pm_setup();
    for (int d = 0; d < 2; d++) begin
      henv.sbl[d].pm_ok = 1'b1;
      drive_ctrl(d, 2'd0);
    end
    henv.pltsm.pm_both = 1'b1;
    t.cycles(2);
  endtask

  // Die a asks for L1 with PM allowed: both reach LS_L1, then die a leaves it (link kept).
  task automatic l1_round_trip(int a, string what);
    int unsigned n;
    ask(a, 2'd1);
    wait_both(dnb_pkg::LS_L1, 6000, n);
    rpt.check(n < 6000, $sformatf(
              "%s: not both in LS_L1 %0d cycles after die %0d's request", what, n, a));
    ask(a, 2'd0, 1'b1);
    wait_both(dnb_pkg::LS_ACTIVE, 6000, n);
    rpt.check(n < 6000, $sformatf("%s: not both back in LS_ACTIVE %0d cycles after PM exit", what, n
              ));
    t.cycles(4);
  endtask

  //  pm_deny   CTRL.PM_DENY: die 1 refuses die 0's L1 request with LM_PM_NAK at once (no
  //            drain: its FDI stays ready), die 0 gives up with ERR_PM_NAK on that answer
  //            (before its own wait of TRAIN_TIMEOUT ends) and its FDI is ready again; then
  //            die 0's own local request under PM_DENY gives ERR_PM_NAK and sends nothing;
  //            with PM_DENY clear again an L1 entry and exit work.
  task automatic sc_pm_deny();
    int unsigned n;
    int unsigned nak0   [2];
    int unsigned req0   [2];
    int unsigned pnak0  [2];
    int unsigned ack0   [2];
    bit          ready1;
    string       what;
    t.bring_up();
    pm_setup();
    idle_link("pm_deny");
    what = "pm_deny: die 1 refuses die 0's request";
    deny[1] = 1'b1;
    drive_ctrl(1, 2'd0);
    t.cycles(4);
    for (int d = 0; d < 2; d++) begin
      nak0[d]  = henv.n_err[d][dnb_pkg::ERR_PM_NAK];
      req0[d]  = henv.sbl[d].n_op[dnb_pkg::LM_PM_REQ];
      pnak0[d] = henv.sbl[d].n_op[dnb_pkg::LM_PM_NAK];
      ack0[d]  = henv.sbl[d].n_op[dnb_pkg::LM_PM_ACK];
    end
    ask(0, 2'd1);
    n = 1;
    ready1 = 1'b1;
    while (!(henv.n_err[0][dnb_pkg::ERR_PM_NAK] > nak0[0] &&
             henv.vif[0].lsm_state == dnb_pkg::LS_ACTIVE && henv.vif[0].tx_ready == '1) &&
           n < 2 * tt_ctrl) begin
      t.cycles(1);
      n++;
      if (henv.vif[1].tx_ready != '1) ready1 = 1'b0;
    end
    rpt.check(henv.n_err[0][dnb_pkg::ERR_PM_NAK] == nak0[0] + 1 && n < tt_ctrl, $sformatf(
              "%s: die 0 logged ERR_PM_NAK %0d times and had its FDI ready in %s %0d %s %0d",
              what,
              henv.n_err[0][dnb_pkg::ERR_PM_NAK] - nak0[0],
              henv.vif[0].lsm_state.name(),
              n,
              "cycles after its request, want once and below",
              tt_ctrl
              ));
    rpt.check(
        henv.sbl[1].n_op[dnb_pkg::LM_PM_NAK] == pnak0[1] + 1 &&
              henv.sbl[1].n_op[dnb_pkg::LM_PM_ACK] == ack0[1] &&
              henv.sbl[1].n_op[dnb_pkg::LM_PM_REQ] == req0[1],
        $sformatf(
        "%s: die 1 sent %0d LM_PM_NAK, %0d LM_PM_ACK, %0d LM_PM_REQ; want 1, 0, 0",
        what,
        henv.sbl[1].n_op[dnb_pkg::LM_PM_NAK] - pnak0[1],
        henv.sbl[1].n_op[dnb_pkg::LM_PM_ACK] - ack0[1],
        henv.sbl[1].n_op[dnb_pkg::LM_PM_REQ] - req0[1]
        ));
    rpt.check(ready1 && henv.n_err[1][dnb_pkg::ERR_PM_NAK] == nak0[1], $sformatf(
              "%s: die 1's FDI ready %s, ERR_PM_NAK %0d times on die 1 (want ready, 0)",
              what,
              ready1 ? "throughout" : "dropped",
              henv.n_err[1][dnb_pkg::ERR_PM_NAK] - nak0[1]
              ));
    $display("MEASURED adapter_hang %s_pm_deny_partner_cycles %0d (die 0's CTRL.PM_REQ to %s",
             name, n, "its ERR_PM_NAK and FDI ready in LS_ACTIVE; die 1 has PM_DENY)");
    // Die 0's own request while its PM_DENY is set.
    what = "pm_deny: die 0 refuses its own request";
    deny[1] = 1'b0;
    deny[0] = 1'b1;
    drive_ctrl(0, 2'd0);
    drive_ctrl(1, 2'd0);
    t.cycles(4);
    nak0[0] = henv.n_err[0][dnb_pkg::ERR_PM_NAK];
    req0[0] = henv.sbl[0].n_op[dnb_pkg::LM_PM_REQ];
    ask(0, 2'd2);
    ready1 = 1'b1;
    for (n = 0; n < 200; n++) begin
      t.cycles(1);
      if (henv.vif[0].tx_ready != '1 || henv.vif[0].lsm_state != dnb_pkg::LS_ACTIVE) begin
        ready1 = 1'b0;
      end
    end
    rpt.check(
        henv.n_err[0][dnb_pkg::ERR_PM_NAK] == nak0[0] + 1 &&
              henv.sbl[0].n_op[dnb_pkg::LM_PM_REQ] == req0[0] && ready1,
        $sformatf(
        "%s: ERR_PM_NAK %0d times, %0d LM_PM_REQ sent, FDI ready and LS_ACTIVE %s",
        what,
        henv.n_err[0][dnb_pkg::ERR_PM_NAK] - nak0[0],
        henv.sbl[0].n_op[dnb_pkg::LM_PM_REQ] - req0[0],
        ready1 ? "kept" : "lost"
        ));
    for (int d = 0; d < 2; d++) begin
      rpt.check(henv.pltsm.n_l1_req[d] == 0 && henv.pltsm.n_l2_req[d] == 0, $sformatf(
                "pm_deny: die %0d requested L1 or L2 on the RDI while PM was refused", d));
    end
    deny[0] = 1'b0;
    drive_ctrl(0, 2'd0);
    t.cycles(4);
    l1_round_trip(0, "pm_deny: PM allowed again");
  endtask

  //  pm_ack_lost  die 1's LM_PM_ACK to die 0's L1 request is lost on the sideband: die 1
  //            requests RDI_REQ_L1 alone, the PHYs (which enter only when both ask) stay in
  //            ACTIVE, and die 1 gives up within TRAIN_TIMEOUT/2 of its request's first cycle
  //            with ERR_PM_NAK and a retrain (PHY entry time-out); the retrain aborts die 0's
  //            wait for the answer (no ERR_PM_NAK on die 0: its wait of TRAIN_TIMEOUT is still
  //            running); both dies are back in LS_ACTIVE with link_up kept; then an L1 entry
  //            and exit work.
  task automatic sc_pm_ack_lost();
    int unsigned n;
    int unsigned t_req;
    int unsigned t_rt;
    int unsigned nak0   [2];
    int unsigned rt0    [2];
    int unsigned up0    [2];
    bit          rt_seen[2];
    string       what;
    what = "pm_ack_lost";
    t.bring_up();
    pm_setup();
    idle_link(what);
    for (int d = 0; d < 2; d++) begin
      nak0[d] = henv.n_err[d][dnb_pkg::ERR_PM_NAK];
      up0[d] = henv.n_link_up[d];
      rt_seen[d] = 1'b0;
    end
    henv.sbl[1].drop_op = dnb_pkg::LM_PM_ACK;
    henv.sbl[1].drop_count = 1;
    ask(0, 2'd1);
    // Die 1's request for L1 on its RDI.
    n = 0;
    while (henv.vif[1].rdi_state_req != dnb_pkg::RDI_REQ_L1 && n < 2000) begin
      t.cycles(1);
      n++;
    end
    t_req = 0;
    // The LM_PM_ACK leaves the sideband queue a few cycles after the request (ready is random).
    while (henv.sbl[1].n_dropped_op == 0 && t_req < 100) begin
      t.cycles(1);
      t_req++;
    end
    rpt.check(
        henv.vif[1].rdi_state_req == dnb_pkg::RDI_REQ_L1 && henv.sbl[1].n_dropped_op == 1,
        $sformatf(
        "%s: die 1 never requested L1 (LM_PM_ACK dropped %0d times)", what, henv.sbl[1].n_dropped_op
        ));
    // From the request's first cycle (t_req cycles ago) to die 1's LS_RETRAIN.
    while (henv.vif[1].lsm_state != dnb_pkg::LS_RETRAIN && t_req < 2 * tt_ctrl) begin
      t.cycles(1);
      t_req++;
      for (int d = 0; d < 2; d++) if (henv.vif[d].lsm_state == dnb_pkg::LS_RETRAIN) rt_seen[d] = 1;
    end
    rpt.check(henv.vif[1].lsm_state == dnb_pkg::LS_RETRAIN && t_req <= tt_ctrl / 2 + 2, $sformatf(
              "%s: die 1 in %s %0d cycles after its RDI_REQ_L1, %s %0d",
              what,
              henv.vif[1].lsm_state.name(),
              t_req,
              "expected LS_RETRAIN within",
              tt_ctrl / 2 + 2
              ));
    $display("MEASURED adapter_hang %s_pm_ack_lost_cycles %0d (die 1's RDI_REQ_L1 to its %s %0d)",
             name, t_req, "LS_RETRAIN; TRAIN_TIMEOUT", tt_ctrl);
    t_rt = 0;
    while (!(henv.vif[0].lsm_state == dnb_pkg::LS_ACTIVE &&
             henv.vif[1].lsm_state == dnb_pkg::LS_ACTIVE && rt_seen[0]) && t_rt < 4000) begin
      t.cycles(1);
      t_rt++;
      for (int d = 0; d < 2; d++) if (henv.vif[d].lsm_state == dnb_pkg::LS_RETRAIN) rt_seen[d] = 1;
    end
    rpt.check(t_rt < 4000 && rt_seen[0], $sformatf(
              "%s: %0d cycles after die 1's retrain: states %s/%s, die 0 %s LS_RETRAIN",
              what,
              t_rt,
              henv.vif[0].lsm_state.name(),
              henv.vif[1].lsm_state.name(),
              rt_seen[0] ? "passed" : "did not pass"
              ));
    rpt.check(
        henv.n_err[1][dnb_pkg::ERR_PM_NAK] == nak0[1] + 1 &&
              henv.n_err[0][dnb_pkg::ERR_PM_NAK] == nak0[0],
        $sformatf(
        "%s: ERR_PM_NAK %0d times on die 0 and %0d on die 1, want 0 and 1",
        what,
        henv.n_err[0][dnb_pkg::ERR_PM_NAK] - nak0[0],
        henv.n_err[1][dnb_pkg::ERR_PM_NAK] - nak0[1]
        ));
    rpt.check(
        henv.n_link_up[0] == up0[0] && henv.n_link_up[1] == up0[1] && henv.pltsm.n_l1_req[0] == 0,
        $sformatf(
        "%s: link_up raised again %0d/%0d times, die 0 requested L1 %0d times (want 0)",
        what,
        henv.n_link_up[0] - up0[0],
        henv.n_link_up[1] - up0[1],
        henv.pltsm.n_l1_req[0]
        ));
    t.cycles(4);
    l1_round_trip(0, "pm_ack_lost: a later L1 entry");
  endtask

  //  pm_l2_in_l1  both dies in LS_L1 (die 0 asked): die 0's CTRL.PM_REQ for L2 is refused
  //            with ERR_PM_NAK and both stay in LS_L1 (no L2 request on the RDI, no PM
  //            message); its request for L1 there is covered (no event); die 1's L2 request
  //            in L1 is refused the same way; after PM exit, an L2 request in LS_ACTIVE takes
  //            both dies to LS_L2, and PM exit from L2 brings the link up again.
  task automatic sc_pm_l2_in_l1();
    int unsigned n;
    int unsigned nak0 [2];
    int unsigned msgs0[2];
    int unsigned l2r0 [2];
    string       what;
    what = "pm_l2_in_l1";
    t.bring_up();
    pm_setup();
    idle_link(what);
    ask(0, 2'd1);
    wait_both(dnb_pkg::LS_L1, 6000, n);
    rpt.check(n < 6000, $sformatf("%s: not both in LS_L1 %0d cycles after die 0's request", what, n
              ));
    t.cycles(20);
    for (int k = 0; k < 3; k++) begin
      // k = 0: die 0 asks for L2; 1: die 0 for L1 (covered); 2: die 1 for L2.
      int d = (k == 2) ? 1 : 0;
      for (int e = 0; e < 2; e++) begin
        nak0[e] = henv.n_err[e][dnb_pkg::ERR_PM_NAK];
        msgs0[e] = henv.sbl[e].n_op[dnb_pkg::LM_PM_REQ] + henv.sbl[e].n_op[dnb_pkg::LM_PM_ACK] +
            henv.sbl[e].n_op[dnb_pkg::LM_PM_NAK];
        l2r0[e] = henv.pltsm.n_l2_req[e];
      end
      ask(d, (k == 1) ? 2'd1 : 2'd2);
      t.cycles(200);
      for (int e = 0; e < 2; e++) begin
        rpt.check(
            henv.vif[e].lsm_state == dnb_pkg::LS_L1 &&
                  henv.n_err[e][dnb_pkg::ERR_PM_NAK] == nak0[e] + ((e == d && k != 1) ? 1 : 0) &&
                  henv.pltsm.n_l2_req[e] == l2r0[e] &&
                  henv.sbl[e].n_op[dnb_pkg::LM_PM_REQ] + henv.sbl[e].n_op[dnb_pkg::LM_PM_ACK] +
                  henv.sbl[e].n_op[dnb_pkg::LM_PM_NAK] == msgs0[e],
            $sformatf(
            "%s: die %0d asked for L%0d in LS_L1: die %0d in %s, %0d ERR_PM_NAK %s%s",
            what,
            d,
            (k == 1) ? 1 : 2,
            e,
            henv.vif[e].lsm_state.name(),
            henv.n_err[e][dnb_pkg::ERR_PM_NAK] - nak0[e],
            "(want LS_L1, one on the asking die for L2, none for L1), ",
            "or an L2 request or PM message"
            ));
      end
    end
    ask(0, 2'd0, 1'b1);
    wait_both(dnb_pkg::LS_ACTIVE, 6000, n);
    rpt.check(n < 6000, $sformatf("%s: not both in LS_ACTIVE %0d cycles after PM exit", what, n));
    t.cycles(4);
    henv.allow_drop = 1'b1;
    ask(0, 2'd2);
    wait_both(dnb_pkg::LS_L2, 6000, n);
    rpt.check(
        n < 6000, $sformatf(
        "%s: not both in LS_L2 %0d cycles after die 0's L2 request %s", what, n, "in LS_ACTIVE"));
    t.pm_exit_all(1'b1, what);
    henv.allow_drop = 1'b0;
  endtask

  task automatic run();
    fork
      mon.run();
    join_none
    case (hang)
      "rsp_late": sc_rsp_late();
      "pm_alone": sc_pm_alone();
      "pm_deny": sc_pm_deny();
      "pm_ack_lost": sc_pm_ack_lost();
      "pm_l2_in_l1": sc_pm_l2_in_l1();
      default:    rpt.error($sformatf("%s: unknown +hang=%s", name, hang));
    endcase
    t.traffic_and_drain("final");
    if (hang == "rsp_late") exact_count();
    for (int d = 0; d < 2; d++) begin
      rpt.info($sformatf(
               "%s: die %0d: %0d LM_PM_REQ taken, %0d answers sent, %0d flits sent",
               name,
               d,
               mon.n_pm_req_in[d],
               mon.n_answers[d],
               mon.n_flit_tx[d]
               ));
    end
  endtask
endclass
