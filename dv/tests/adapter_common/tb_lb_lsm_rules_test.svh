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
    return h == "rsp_late" || h == "pm_alone";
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

  task automatic run();
    fork
      mon.run();
    join_none
    case (hang)
      "rsp_late": sc_rsp_late();
      "pm_alone": sc_pm_alone();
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
