// Hang scenarios of the adapter loopback test (tb_lb_test's bring-up, traffic, drain and final
// checks on the environment of tb_lb_hang_env), one per run, chosen by +hang=NAME; each is
// bounded by its own cycle limits and the bench's watchdog, prints MEASURED lines for its
// figures, and ends with traffic in both directions and a drain (nothing lost or duplicated,
// every credit back, retry buffers empty):
//  starve        (+lone_class=0 REQ, 1 RSP) CTRL.PARTIAL_FLIT_TIMEOUT = 8 on both dies; die 0
//                offers a stream beat every cycle, and a lone header item of the class now
//                and then: its flit must leave the packer within the adapter section's
//                partial-flit bound (at most A flits taken after the timeout), and it must
//                reach die 1's FDI within that bound at the RDI's flit cadence, three flits
//                ahead in the transmit path and the FDI-to-FDI budget;
//  retrain_acks  every CTRL flit erased on the channel (acks lost), no receive slot freed,
//                REPLAY_TIMEOUT = 0 and a long CREDIT_TIMEOUT; die 0 sends a long burst that
//                die 1 receives in full, then die 1 a short one, still in the channel when a
//                PHY retrain flushes it: die 0's replay is all duplicates for die 1 and die 0
//                has nothing new; from the later die's return to ACTIVE both retry buffers
//                must empty within the bound after a retrain of the adapter section (retry
//                engine);
//  pm_drain      die 1's acks withheld (its CTRL flits erased on the channel, no DATA flit from
//                it) while die 0 holds unacknowledged flits; +pm_mode=0: die 0 asks for L1 and
//                must give up the drain with ERR_PM_NAK and take FDI items again within
//                TRAIN_TIMEOUT and a few cycles; +pm_mode=1: die 1 asks for L1, die 0 must
//                give up within TRAIN_TIMEOUT/2 of taking the LM_PM_REQ and answer LM_PM_NAK,
//                and die 1 then give up with ERR_PM_NAK (adapter section, link state manager,
//                PM drain time-out); no L1 request, no LM_PM_REQ from die 0;
//  pm_l1l2       (+pm_mode) die 0 asks for L1 and die 1 for L2: in the same cycle (0), die 1
//                a cycle later (1), or die 1 one cycle after it took die 0's LM_PM_REQ (2):
//                L2 wins (link state manager: PM requests that meet), both dies request
//                RDI_REQ_L2 and none RDI_REQ_L1, both reach LS_L2, nothing accepted is lost;
//                then PM exit on both, a full bring-up and traffic; or die 1 after its
//                LM_PM_ACK left (3): its L2 request is refused with ERR_PM_NAK, both reach
//                LS_L1, then PM exit through a retrain with link_up kept, and traffic;
//  pm_sweep      die 0 asks for L1, die 1 for L2 at each offset after it took die 0's
//                LM_PM_REQ: each time joined (both in LS_L2) or refused (ERR_PM_NAK on die 1,
//                both in LS_L1), never lost or hung; both outcomes over the sweep;
//  ctrl_mod      (+ctrl_mod=1 stack ID 1, 2 reserved slot type; CRC formats) every CTRL
//                flit of die 1 is rewritten so (good CRC) while die 1 frees die 0's traffic:
//                the credits and acks they carry must reach die 0 (adapter section, receive
//                contract: the destination rule covers DATA flits only, and the unpacker
//                rejects no more than the retry receiver).
class tb_lb_hang_test extends tb_lb_test;
  localparam int unsigned PFT = 8;  // CTRL.PARTIAL_FLIT_TIMEOUT of the starve run
  localparam int unsigned LONE_ITEMS = 4;
  localparam int unsigned LONE_LIMIT = 4000;  // cycles a lone item is waited for at most

  tb_lb_hang_env henv;
  string         hang;
  int unsigned   lone_class;
  int unsigned   pm_mode;
  int unsigned   ctrl_mod;
  bit            stuck;  // a die hangs: the final traffic phase is skipped

  function new(tb_lb_hang_env e, string n, logic [2:0] sup, logic [2:0] m0, logic [2:0] m1,
               bit meas, bit corr, bit retr, int unsigned cd, int unsigned dp, int unsigned rb);
    super.new(e, n, sup, m0, m1, meas, corr, retr, cd, dp, rb);
    henv = e;
    if (!$value$plusargs("hang=%s", hang)) hang = "";
    if (!$value$plusargs("lone_class=%d", lone_class)) lone_class = 0;
    if (!$value$plusargs("pm_mode=%d", pm_mode)) pm_mode = 0;
    if (!$value$plusargs("ctrl_mod=%d", ctrl_mod)) ctrl_mod = 1;
    stuck = 1'b0;
  endfunction

  // FDI-to-FDI budget of one item on an idle link (performance section, latency budget: the
  // adapter's transmit registers, the RDI channel and the receive registers).
  function int unsigned pipe_cycles();
    return 3 + chan_delay + 2;
  endfunction

  task automatic wait_idle(string what);
    int unsigned n;
    n = 0;
    while ((env.drv[0].busy() || env.drv[1].busy() || env.sb[0].outstanding() != 0 ||
            env.sb[1].outstanding() != 0) && n < 2000) begin
      cycles(1);
      n++;
    end
    rpt.check(n < 2000, $sformatf("%s: %s: traffic not delivered within %0d cycles", name, what, n
              ));
  endtask

  task automatic pulse_pm(int d, logic [1:0] req);
    dnb_pkg::dnb_ctrl_t c;
    c = env.vif[d].ctrl;
    c.pm_req = req;
    env.vif[d].ctrl <= c;
  endtask

  task automatic pulse_pm_exit(int d);
    dnb_pkg::dnb_ctrl_t c;
    c = env.vif[d].ctrl;
    c.pm_exit = 1'b1;
    env.vif[d].ctrl <= c;
  endtask

  task automatic restore_ctrl();
    for (int d = 0; d < 2; d++) env.vif[d].ctrl <= ctrl_value(d);
  endtask

  // Both dies carry traffic, then everything is drained.
  task automatic traffic_and_drain(string what);
    for (int d = 0; d < 2; d++) begin
      set_traffic(d, 50, 50, 50, 30);
      env.rcv[d].free_pct = 100;
      env.rcv[d].free_max = 16;
    end
    cycles(400);
    drain(what);
  endtask

  // ---------------------------------------------------------------------------------------
  task automatic ph_starve();
    dnb_pkg::dnb_ctrl_t c;
    int unsigned        arb;
    int unsigned        bound;
    int unsigned        maxw;
    int unsigned        maxp;
    int unsigned        maxt;
    int unsigned        n;
    int unsigned        late;
    int unsigned        lost;
    string              cname;
    cname = (lone_class == 0) ? "req" : "rsp";
    for (int d = 0; d < 2; d++) begin
      c = ctrl_value(d);
      c.partial_flit_timeout = 8'(PFT);
      env.vif[d].ctrl <= c;
    end
    // Adapter section, packer, partial-flit bound: A = the other three requesters' weights
    // plus one each, plus 3 flits.
    arb = 3;
    for (int r = 0; r < 4; r++) begin
      if (r != int'(lone_class)) arb += int'(c.arb_weight[4*r+:4]) + 1;
    end
    // At the FDI: that bound at the RDI's flit cadence, the retry transmitter's two stages and
    // the TX gearbox ahead of the flit (3 flits), and the FDI-to-FDI budget of an idle link.
    bound = PFT + (arb + 3) * flit_cycles() + pipe_cycles();
    // The stream saturates die 0's packer; die 1 frees at once.
    set_traffic(0, 0, 0, 100, 0);
    env.drv[1].enabled  = 1'b0;
    env.rcv[1].free_pct = 100;
    env.rcv[1].free_max = 16;
    cycles(300);
    maxw = 0;
    maxp = 0;
    maxt = 0;
    late = 0;
    lost = 0;
    for (int k = 0; k < int'(LONE_ITEMS); k++) begin
      henv.lone_start(0, lone_class, PFT);
      env.drv[0].hdr_pct[lone_class]   = 100;
      env.drv[0].offer_pct[lone_class] = 100;
      cycles(1);
      env.drv[0].offer_pct[lone_class] = 0;
      n = 0;
      while (!henv.lone_done && n < LONE_LIMIT) begin
        cycles(1);
        n++;
      end
      if (!henv.lone_done || !henv.lone_packed) begin
        lost++;
        rpt.error($sformatf(
                  "%s: starve: lone %s item %0d not on die 1's FDI %0d cycles after %s",
                  name,
                  cname,
                  k,
                  LONE_LIMIT,
                  henv.lone_seen ? "its FDI handshake" : "its offer"
                  ));
        break;
      end
      if (henv.lone_wait > maxw) maxw = henv.lone_wait;
      if (henv.lone_pack_wait > maxp) maxp = henv.lone_pack_wait;
      if (henv.lone_takes > maxt) maxt = henv.lone_takes;
      if (henv.lone_wait > bound || henv.lone_takes > arb) late++;
      rpt.info($sformatf(
               "%s: starve: lone %s item %0d: %0d cycles to the packer output (%0d %s), %0d %s",
               name,
               cname,
               k,
               henv.lone_pack_wait,
               henv.lone_takes,
               "flits taken after the timeout",
               henv.lone_wait,
               "to die 1's FDI"
               ));
      cycles(50);
    end
    henv.lone_arm = 1'b0;
    rpt.check(late == 0 && lost == 0, $sformatf(
              "%s: starve: %0d of %0d lone %s items late: %0d %s %0d; FDI to FDI %0d, %s %0d%s",
              name,
              late,
              LONE_ITEMS,
              cname,
              maxt,
              "flits taken after the timeout, A =",
              arb,
              maxw,
              "bound",
              bound,
              lost != 0 ? ", one lost" : ""
              ));
    $display(
        "MEASURED adapter_hang %s_lone_%s_packer_cycles %0d%s %s", name, cname, maxp,
        lost != 0 ? "+" : "",
        $sformatf(
            "(FDI handshake to the packer output; %0d flits taken after the timeout %0d, A = %0d)",
            maxt, PFT, arb));
    $display("MEASURED adapter_hang %s_lone_%s_wait_cycles %0d%s %s", name, cname, maxw,
             lost != 0 ? "+" : "",
             $sformatf(
                 "(FDI to partner FDI, stream saturated; bound %0d = %0d + (%0d + 3) x %0d + %0d)",
                 bound, PFT, arb, flit_cycles(), pipe_cycles()));
    restore_ctrl();
    drain("starve");
  endtask

  // ---------------------------------------------------------------------------------------
  task automatic ph_retrain_acks();
    dnb_pkg::dnb_ctrl_t c;
    int unsigned        n;
    int unsigned        fc;
    int unsigned        lat;
    int unsigned        bound;
    int unsigned        limit;
    int unsigned        used  [2];
    int unsigned        ato;
    int unsigned        ct;
    int unsigned        pct;
    ato = 16;
    ct  = 4000;
    fc  = flit_cycles();
    for (int d = 0; d < 2; d++) begin
      c = ctrl_value(d);
      c.replay_timeout = 16'd0;
      c.ack_timeout = 16'(ato);
      c.credit_timeout = 16'(ct);
      env.vif[d].ctrl <= c;
      env.rcv[d].free_pct  = 0;
      // Every CTRL flit (and the acks in it) is lost until the retrain.
      env.ch[d].cred_erase = 1'b1;
    end
    cycles(4);
    // Die 0 (the die whose PHY leaves the retrain first) sends a long burst that die 1
    // receives in full and never acknowledges: after the retrain all die 0 replays are
    // duplicates for die 1, and it has nothing new to send. Fewer flits than RETRY_DEPTH.
    pct = (depth >= 64) ? 100 : 20;
    set_traffic(0, pct, pct, pct, 20);
    cycles(((depth >= 64) ? 40 : 5) * fc);
    env.drv[0].enabled = 1'b0;
    wait_idle("retrain_acks burst");
    // Die 1's last flits (which would acknowledge die 0's) are still in the channel when the
    // retrain flushes it: after the retrain die 1 replays them, new for die 0, whose ack of
    // them falls due while its own replay runs.
    set_traffic(1, 100, 100, 100, 20);
    n = 0;
    while (env.vif[1].adp_retry_used == 0 && n < 200) begin
      cycles(1);
      n++;
    end
    env.drv[1].enabled = 1'b0;
    cycles(2);
    for (int d = 0; d < 2; d++) used[d] = env.vif[d].adp_retry_used;
    rpt.check(
        used[0] != 0 && used[1] != 0 && env.sb[0].outstanding() == 0 &&
                  env.sb[1].outstanding() != 0,
        $sformatf(
        "%s: retrain_acks: %0d/%0d flits held, %0d/%0d slots in flight at the retrain",
        name,
        used[0],
        used[1],
        env.sb[0].outstanding(),
        env.sb[1].outstanding()
        ));
    for (int d = 0; d < 2; d++) env.ch[d].cred_erase = 1'b0;
    env.ltsm.retrain(1);
    n = 0;
    while (env.vif[0].lsm_state == dnb_pkg::LS_ACTIVE && n < 50) begin
      cycles(1);
      n++;
    end
    n = 0;
    while (!(env.vif[0].lsm_state == dnb_pkg::LS_ACTIVE &&
             env.vif[1].lsm_state == dnb_pkg::LS_ACTIVE) && n < 2000) begin
      cycles(1);
      n++;
    end
    rpt.check(n < 2000, $sformatf("%s: retrain_acks: not back in ACTIVE", name));
    // Adapter section, retry engine, bound after a retrain: from the later die's return to
    // LS_ACTIVE, 2 x (3 + L) + (RETRY_DEPTH + 4) x F + ACK_TIMEOUT, with L the one-way flit
    // latency (2 + channel + 2, and the TX gearbox's gap slot) and F the flit time.
    lat = 2 + chan_delay + 2 + 1;
    bound = 2 * (3 + lat) + (depth + 4) * fc + ato;
    limit = 4 * bound + 2000;
    n = 0;
    while (!(env.vif[0].adp_retry_used == 0 && env.vif[1].adp_retry_used == 0) && n < limit) begin
      cycles(1);
      n++;
    end
    rpt.check(n <= bound, $sformatf(
              "%s: retrain_acks: retry buffers %0d/%0d after %0d cycles in ACTIVE, bound %0d",
              name,
              env.vif[0].adp_retry_used,
              env.vif[1].adp_retry_used,
              n,
              bound
              ));
    $display("MEASURED adapter_hang %s_retry_empty_after_retrain_cycles %0d%s %s", name, n,
             n >= limit ? "+" : "",
             $sformatf(
                 "(held %0d/%0d flits; bound %0d = 2 x (3 + %0d) + (%0d + 4) x %0d + %0d; %s)",
                 used[0], used[1], bound, lat, depth, fc, ato,
                 "REPLAY_TIMEOUT 0, CREDIT_TIMEOUT 4000, CTRL flits erased until the retrain"));
    if (n > bound) begin
      rpt.info($sformatf(
               "%s: retrain_acks: die 0 %0d, die 1 %0d flits still held",
               name,
               env.vif[0].adp_retry_used,
               env.vif[1].adp_retry_used
               ));
    end
    restore_ctrl();
    traffic_and_drain("retrain_acks");
  endtask

  // ---------------------------------------------------------------------------------------
  // Die 0's control values of the run: no replay timer (a replay would end in escalation and
  // a retrain, which aborts the PM entry), TRAIN_TIMEOUT tt.
  function dnb_pkg::dnb_ctrl_t pm_drain_ctrl0(int unsigned tt);
    dnb_pkg::dnb_ctrl_t c;
    c = ctrl_value(0);
    c.replay_timeout = 16'd0;
    c.train_timeout = 24'(tt);
    return c;
  endfunction

  // Cycles until die d logs ERR_PM_NAK (from e0) and is in LS_ACTIVE with its FDI ready in
  // every class, at most lim; t_nak gets the cycle count of the ERR_PM_NAK.
  task automatic wait_gave_up(int d, int unsigned e0, int unsigned lim, output int unsigned t_nak,
                              output int unsigned t_rdy);
    t_nak = 0;
    while (env.n_err[d][dnb_pkg::ERR_PM_NAK] == e0 && t_nak < lim) begin
      cycles(1);
      t_nak++;
    end
    t_rdy = t_nak;
    while (!(env.vif[d].lsm_state == dnb_pkg::LS_ACTIVE && env.vif[d].tx_ready == '1) &&
           t_rdy < lim) begin
      cycles(1);
      t_rdy++;
    end
  endtask

  // pm_mode 0: die 0 asks for L1 itself; 1: die 1 asks, die 0 (which cannot drain) owes the
  // answer and gives up after TRAIN_TIMEOUT/2 with LM_PM_NAK (adapter section, link state
  // manager, PM drain time-out).
  task automatic ph_pm_drain();
    dnb_pkg::dnb_ctrl_t c;
    int unsigned        tt;
    int unsigned        n;
    int unsigned        t_nak;
    int unsigned        t_rdy;
    int unsigned        t_nak1;
    int unsigned        t_rdy1;
    int unsigned        lim;
    int unsigned        bound;
    int unsigned        e0      [2];
    int unsigned        req0    [2];
    int unsigned        pnak0   [2];
    int unsigned        acc0;
    bit                 reached;
    string              what;
    string              from;
    tt   = 2000;
    lim  = 3 * tt + 2000;
    what = $sformatf("pm_drain mode %0d", pm_mode);
    for (int d = 0; d < 2; d++) env.sbl[d].pm_ok = 1'b1;
    env.vif[0].ctrl <= pm_drain_ctrl0(tt);
    c = ctrl_value(1);
    c.ack_threshold = 8'd255;
    c.ack_timeout = 16'hFFFF;
    c.train_timeout = 24'(tt);
    env.vif[1].ctrl <= c;
    env.ch[1].cred_erase = 1'b1;
    env.drv[1].enabled   = 1'b0;
    cycles(4);
    // Fewer flits than RETRY_DEPTH, so that all of them reach die 1.
    set_traffic(0, 30, 30, 30, 50);
    cycles(8);
    env.drv[0].enabled = 1'b0;
    wait_idle("pm_drain traffic");
    rpt.check(env.vif[0].adp_retry_used != 0 && env.vif[1].adp_retry_used == 0, $sformatf(
              "%s: retry buffers hold %0d/%0d flits before the PM request (want die 0 only)",
              what,
              env.vif[0].adp_retry_used,
              env.vif[1].adp_retry_used
              ));
    for (int d = 0; d < 2; d++) begin
      e0[d]    = env.n_err[d][dnb_pkg::ERR_PM_NAK];
      req0[d]  = env.sbl[d].n_op[dnb_pkg::LM_PM_REQ];
      pnak0[d] = env.sbl[d].n_op[dnb_pkg::LM_PM_NAK];
    end
    pulse_pm(pm_mode == 0 ? 0 : 1, 2'd1);
    cycles(1);
    env.vif[0].ctrl <= pm_drain_ctrl0(tt);
    env.vif[1].ctrl <= c;
    n = 1;
    reached = 1'b0;
    if (pm_mode != 0) begin
      // Die 0 takes die 1's LM_PM_REQ (the cycle that just ended) and starts its drain.
      while (!reached && n < 1000) begin
        cycles(1);
        n++;
        reached = env.vif[0].sb_rx_valid && env.vif[0].sb_rx_ready &&
            env.vif[0].sb_rx_msg.opcode == dnb_pkg::LM_PM_REQ;
      end
      rpt.check(reached, $sformatf("%s: die 0 never took die 1's LM_PM_REQ", what));
      n = 0;
    end
    // Drain step: the packer takes no item, flits unacknowledged.
    reached = 1'b0;
    while (!reached && n < 200) begin
      cycles(1);
      n++;
      reached = env.vif[0].tx_ready == '0 && env.vif[0].adp_retry_used != 0;
    end
    rpt.check(reached, $sformatf("%s: die 0 never stopped its FDI for the drain", what));
    bound = ((pm_mode == 0) ? tt : tt / 2) + 16;
    wait_gave_up(0, e0[0], lim, t_nak, t_rdy);
    t_nak += n;
    t_rdy += n;
    rpt.check(env.n_err[0][dnb_pkg::ERR_PM_NAK] > e0[0] && t_rdy <= bound, $sformatf(
              "%s: ERR_PM_NAK %0d after %0d cycles, FDI ready in %s after %0d, %s %0d",
              what,
              env.n_err[0][dnb_pkg::ERR_PM_NAK] - e0[0],
              t_nak,
              env.vif[0].lsm_state.name(),
              t_rdy,
              "bound",
              bound
              ));
    rpt.check(env.sbl[0].n_op[dnb_pkg::LM_PM_REQ] == req0[0], $sformatf(
              "%s: die 0 sent LM_PM_REQ with flits unacknowledged", what));
    if (pm_mode != 0) begin
      // Die 1 gives up too, on the LM_PM_NAK: within the sideband delay (and the queues'
      // random ready) of die 0's giving up, long before its own wait of TRAIN_TIMEOUT ends.
      wait_gave_up(1, e0[1], lim, t_nak1, t_rdy1);
      rpt.check(env.n_err[1][dnb_pkg::ERR_PM_NAK] > e0[1] && t_nak1 <= 2 * env.sbl[0].delay + 16,
                $sformatf(
                "%s: die 1 ERR_PM_NAK %0d, %0d cycles after die 0 gave up, %s %0d",
                what,
                env.n_err[1][dnb_pkg::ERR_PM_NAK] - e0[1],
                t_nak1,
                "bound",
                2 * env.sbl[0].delay + 16
                ));
      rpt.check(env.sbl[1].n_op[dnb_pkg::LM_PM_NAK] == pnak0[1], $sformatf(
                "%s: die 1 sent LM_PM_NAK", what));
    end
    rpt.check(env.sbl[0].n_op[dnb_pkg::LM_PM_NAK] == pnak0[0] + ((pm_mode == 0) ? 0 : 1), $sformatf(
              "%s: die 0 sent %0d LM_PM_NAK, expected %0d",
              what,
              env.sbl[0].n_op[dnb_pkg::LM_PM_NAK] - pnak0[0],
              (pm_mode == 0) ? 0 : 1
              ));
    rpt.check(henv.pltsm.n_l1_req[0] == 0 && henv.pltsm.n_l1_req[1] == 0, $sformatf(
              "%s: L1 requested on the RDI (%0d/%0d)",
              what,
              henv.pltsm.n_l1_req[0],
              henv.pltsm.n_l1_req[1]
              ));
    from = (pm_mode == 0) ? "CTRL.PM_REQ" : "die 1's LM_PM_REQ taken";
    $display(
        "MEASURED adapter_hang %s_pm_drain_giveup_cycles %0d%s %s", name, t_rdy,
        t_rdy >= lim ? "+" : "",
        $sformatf(
            "(%s to die 0's FDI ready in ACTIVE; ERR_PM_NAK at %0d; TRAIN_TIMEOUT %0d, %s %0d)",
            from, t_nak, tt, "bound", bound));
    env.ch[1].cred_erase = 1'b0;
    restore_ctrl();
    if (env.n_err[0][dnb_pkg::ERR_PM_NAK] == e0[0]) begin
      // Die 0 is still in its drain: nothing more to learn from traffic.
      stuck = 1'b1;
      return;
    end
    acc0 = env.drv[0].n_accepted[0] + env.drv[0].n_accepted[1] + env.drv[0].n_accepted[2];
    traffic_and_drain(what);
    rpt.check(env.drv[0].n_accepted[0] + env.drv[0].n_accepted[1] + env.drv[0].n_accepted[2] > acc0,
              $sformatf("%s: die 0 took no FDI item after giving up", what));
  endtask

  // ---------------------------------------------------------------------------------------
  task automatic ph_pm_l1l2();
    int unsigned         n;
    int unsigned         t;
    int unsigned         lost0 [2];
    int unsigned         nak0  [2];
    int unsigned         up0   [2];
    int unsigned         ack0;
    bit                  taken;
    string               what;
    dnb_pkg::lsm_state_e lvl;
    what = $sformatf("pm_l1l2 mode %0d", pm_mode);
    for (int d = 0; d < 2; d++) begin
      env.sbl[d].pm_ok = 1'b1;
      set_traffic(d, 30, 30, 30, 30);
      lost0[d] = env.sb[d].n_link_lost;
      nak0[d]  = env.n_err[d][dnb_pkg::ERR_PM_NAK];
      up0[d]   = env.n_link_up[d];
    end
    henv.pltsm.clear_pm();
    ack0 = env.sbl[1].n_op[dnb_pkg::LM_PM_ACK];
    env.allow_drop = 1'b1;
    cycles(200);
    pulse_pm(0, 2'd1);
    if (pm_mode == 0) pulse_pm(1, 2'd2);
    cycles(1);
    restore_ctrl();
    t = 1;
    if (pm_mode == 1) begin
      pulse_pm(1, 2'd2);
      cycles(1);
      restore_ctrl();
      t++;
    end else if (pm_mode == 2) begin
      // Die 1 takes die 0's LM_PM_REQ from its queue in the cycle that just ended.
      taken = 1'b0;
      while (!taken && t < 2000) begin
        cycles(1);
        t++;
        taken = env.vif[1].sb_rx_valid && env.vif[1].sb_rx_ready &&
            env.vif[1].sb_rx_msg.opcode == dnb_pkg::LM_PM_REQ;
      end
      rpt.check(taken, $sformatf("%s: die 1 never took an LM_PM_REQ", what));
      pulse_pm(1, 2'd2);
      cycles(1);
      restore_ctrl();
      t++;
    end else if (pm_mode == 3) begin
      // Die 1 has answered die 0's L1 request (its LM_PM_ACK left): too late to join.
      while (env.sbl[1].n_op[dnb_pkg::LM_PM_ACK] == ack0 && t < 2000) begin
        cycles(1);
        t++;
      end
      rpt.check(env.sbl[1].n_op[dnb_pkg::LM_PM_ACK] != ack0, $sformatf(
                "%s: die 1 never answered LM_PM_ACK", what));
      pulse_pm(1, 2'd2);
      cycles(1);
      restore_ctrl();
      t++;
    end
    for (int d = 0; d < 2; d++) env.drv[d].enabled = 1'b0;
    // Mode 3: the L2 request is refused (ERR_PM_NAK on die 1) and both enter L1; else L2 wins.
    lvl = (pm_mode == 3) ? dnb_pkg::LS_L1 : dnb_pkg::LS_L2;
    while (!(env.vif[0].lsm_state == lvl && env.vif[1].lsm_state == lvl) && t < 6000) begin
      cycles(1);
      t++;
    end
    for (int d = 0; d < 2; d++) begin
      rpt.check(env.vif[d].lsm_state == lvl, $sformatf(
                "%s: die %0d in %s %0d cycles after the requests, expected %s",
                what,
                d,
                env.vif[d].lsm_state.name(),
                t,
                lvl.name()
                ));
      if (pm_mode == 3) begin
        rpt.check(henv.pltsm.n_l2_req[d] == 0 && henv.pltsm.n_l1_req[d] != 0, $sformatf(
                  "%s: die %0d requested L1 %0d times and L2 %0d times on the RDI",
                  what,
                  d,
                  henv.pltsm.n_l1_req[d],
                  henv.pltsm.n_l2_req[d]
                  ));
      end else begin
        rpt.check(henv.pltsm.n_l1_req[d] == 0 && henv.pltsm.n_l2_req[d] != 0, $sformatf(
                  "%s: die %0d requested L1 %0d times and L2 %0d times on the RDI",
                  what,
                  d,
                  henv.pltsm.n_l1_req[d],
                  henv.pltsm.n_l2_req[d]
                  ));
      end
      rpt.check(env.n_err[d][dnb_pkg::ERR_PM_NAK] == nak0[d] + ((pm_mode == 3 && d == 1) ? 1 : 0),
                $sformatf(
                "%s: die %0d logged ERR_PM_NAK %0d times",
                what,
                d,
                env.n_err[d][dnb_pkg::ERR_PM_NAK] - nak0[d]
                ));
      rpt.check(env.sb[d].n_link_lost == lost0[d], $sformatf(
                "%s: %0d slots from die %0d lost at L2 entry (PM entry drains first)",
                what,
                env.sb[d].n_link_lost - lost0[d],
                d
                ));
    end
    $display("MEASURED adapter_hang %s_l1_l2_to_both_%s_cycles %0d%s %s", name,
             (pm_mode == 3) ? "l1" : "l2", t, t >= 6000 ? "+" : "",
             $sformatf("(mode %0d; die 0 L1, die 1 L2; states %s/%s; RDI L1 requests %0d/%0d)",
                       pm_mode, env.vif[0].lsm_state.name(), env.vif[1].lsm_state.name(),
                       henv.pltsm.n_l1_req[0], henv.pltsm.n_l1_req[1]));
    if (pm_mode == 3) begin
      // PM exit from L1 (die 0's CTRL.PM_EXIT): back through LS_RETRAIN, link_up kept.
      pulse_pm_exit(0);
      cycles(1);
      restore_ctrl();
      n = 0;
      while (!(env.vif[0].lsm_state == dnb_pkg::LS_ACTIVE &&
               env.vif[1].lsm_state == dnb_pkg::LS_ACTIVE) && n < 4000) begin
        cycles(1);
        n++;
      end
      rpt.check(n < 4000 && env.n_link_up[0] == up0[0] && env.n_link_up[1] == up0[1], $sformatf(
                "%s: %0d cycles after PM exit in %s/%s, link_up raised %0d/%0d times",
                what,
                n,
                env.vif[0].lsm_state.name(),
                env.vif[1].lsm_state.name(),
                env.n_link_up[0] - up0[0],
                env.n_link_up[1] - up0[1]
                ));
      env.allow_drop = 1'b0;
      traffic_and_drain(what);
      return;
    end
    // PM exit from L2: a full bring-up.
    for (int d = 0; d < 2; d++) pulse_pm_exit(d);
    cycles(1);
    restore_ctrl();
    // Link down in L2, up again in ACTIVE after the bring-up.
    n = 0;
    while (!(env.vif[0].link_up === 1'b1 && env.vif[1].link_up === 1'b1 &&
             env.vif[0].lsm_state == dnb_pkg::LS_ACTIVE &&
             env.vif[1].lsm_state == dnb_pkg::LS_ACTIVE) && n < 10000) begin
      cycles(1);
      n++;
    end
    rpt.check(n < 10000 && env.n_link_up[0] > up0[0] && env.n_link_up[1] > up0[1], $sformatf(
              "%s: %0d cycles after PM exit link_up %b/%b in %s/%s, raised %0d/%0d times",
              what,
              n,
              env.vif[0].link_up,
              env.vif[1].link_up,
              env.vif[0].lsm_state.name(),
              env.vif[1].lsm_state.name(),
              env.n_link_up[0] - up0[0],
              env.n_link_up[1] - up0[1]
              ));
    n_link_up_exp++;
    cycles(4);
    env.allow_drop = 1'b0;
    traffic_and_drain(what);
  endtask

  // ---------------------------------------------------------------------------------------
  // Die 0 asks for L1 on an idle link; die 1 asks for L2 k cycles after it took die 0's
  // LM_PM_REQ, for k = 0, 1, 2 ... Each time the outcome must be one of the two the link
  // state manager defines (PM requests that meet): joined (both in LS_L2, no ERR_PM_NAK, no
  // RDI L1 request) or refused (die 1 logs ERR_PM_NAK once, both in LS_L1, no RDI L2
  // request); then PM exit and traffic. The sweep ends at the first offset at which die 1 is
  // already in LS_L1 when its request is seen (no entry left to meet; at most SWEEP_MAX).
  // Both outcomes must occur over the sweep.
  localparam int unsigned SWEEP_MAX = 40;

  // Die 0 in L1 or L2 entry; returns when both dies are in one of LS_L1 and LS_L2.
  task automatic wait_pm_end(output bit joined, output bit refused);
    int unsigned t;
    t = 0;
    joined = 1'b0;
    refused = 1'b0;
    while (!joined && !refused && t < 6000) begin
      cycles(1);
      t++;
      joined  = env.vif[0].lsm_state == dnb_pkg::LS_L2 && env.vif[1].lsm_state == dnb_pkg::LS_L2;
      refused = env.vif[0].lsm_state == dnb_pkg::LS_L1 && env.vif[1].lsm_state == dnb_pkg::LS_L1;
    end
  endtask

  // PM exit from L2 (both dies: a full bring-up) or L1 (die 0: a retrain, link_up kept).
  task automatic pm_exit_all(bit from_l2, string what);
    int unsigned n;
    int unsigned up0[2];
    for (int d = 0; d < 2; d++) up0[d] = env.n_link_up[d];
    if (from_l2) for (int d = 0; d < 2; d++) pulse_pm_exit(d);
    else pulse_pm_exit(0);
    cycles(1);
    restore_ctrl();
    n = 0;
    while (!(env.vif[0].link_up === 1'b1 && env.vif[1].link_up === 1'b1 &&
             env.vif[0].lsm_state == dnb_pkg::LS_ACTIVE &&
             env.vif[1].lsm_state == dnb_pkg::LS_ACTIVE) && n < 10000) begin
      cycles(1);
      n++;
    end
    rpt.check(
        n < 10000 && env.n_link_up[0] == up0[0] + (from_l2 ? 1 : 0) &&
                  env.n_link_up[1] == up0[1] + (from_l2 ? 1 : 0),
        $sformatf(
        "%s: %0d cycles after PM exit in %s/%s, link_up raised %0d/%0d times",
        what,
        n,
        env.vif[0].lsm_state.name(),
        env.vif[1].lsm_state.name(),
        env.n_link_up[0] - up0[0],
        env.n_link_up[1] - up0[1]
        ));
    if (from_l2) n_link_up_exp++;
    cycles(4);
  endtask

  task automatic ph_pm_sweep();
    int unsigned t;
    int unsigned nak0      [2];
    int unsigned n_join;
    int unsigned n_refuse;
    int unsigned last_join;
    bit          taken;
    bit          joined;
    bit          refused;
    bit          ended;
    string       what;
    for (int d = 0; d < 2; d++) env.sbl[d].pm_ok = 1'b1;
    n_join = 0;
    n_refuse = 0;
    last_join = 0;
    ended = 1'b0;
    for (int unsigned k = 0; k < SWEEP_MAX && !ended; k++) begin
      what = $sformatf("pm_sweep offset %0d", k);
      for (int d = 0; d < 2; d++) begin
        set_traffic(d, 30, 30, 30, 30);
        nak0[d] = env.n_err[d][dnb_pkg::ERR_PM_NAK];
      end
      henv.pltsm.clear_pm();
      env.allow_drop = 1'b1;
      cycles(200);
      // Idle and acknowledged before the request, so that die 1's drain is short and the
      // offsets cross the cycle its LM_PM_ACK is queued.
      for (int d = 0; d < 2; d++) env.drv[d].enabled = 1'b0;
      wait_idle(what);
      cycles(100);
      pulse_pm(0, 2'd1);
      cycles(1);
      restore_ctrl();
      taken = 1'b0;
      t = 0;
      while (!taken && t < 2000) begin
        cycles(1);
        t++;
        taken = env.vif[1].sb_rx_valid && env.vif[1].sb_rx_ready &&
            env.vif[1].sb_rx_msg.opcode == dnb_pkg::LM_PM_REQ;
      end
      rpt.check(taken, $sformatf("%s: die 1 never took an LM_PM_REQ", what));
      // Die 1 took it in the cycle that just ended; its request is seen k + 1 cycles later.
      cycles(k);
      pulse_pm(1, 2'd2);
      cycles(1);
      restore_ctrl();
      // Die 1's state in the cycle its request was seen.
      if (env.vif[1].lsm_state != dnb_pkg::LS_ACTIVE) begin
        rpt.info($sformatf(
                 "%s: die 1 already in %s; the sweep ends", what, env.vif[1].lsm_state.name()));
        ended = 1'b1;
      end
      wait_pm_end(joined, refused);
      cycles(20);
      if (ended) begin
        rpt.check(refused, $sformatf(
                  "%s: dies in %s/%s, expected both in LS_L1",
                  what,
                  env.vif[0].lsm_state.name(),
                  env.vif[1].lsm_state.name()
                  ));
      end else if (joined) begin
        rpt.check(
            henv.pltsm.n_l1_req[0] == 0 && henv.pltsm.n_l1_req[1] == 0 &&
                      env.n_err[0][dnb_pkg::ERR_PM_NAK] == nak0[0] &&
                      env.n_err[1][dnb_pkg::ERR_PM_NAK] == nak0[1],
            $sformatf(
            "%s: both in LS_L2 with RDI L1 requests %0d/%0d, ERR_PM_NAK %0d/%0d",
            what,
            henv.pltsm.n_l1_req[0],
            henv.pltsm.n_l1_req[1],
            env.n_err[0][dnb_pkg::ERR_PM_NAK] - nak0[0],
            env.n_err[1][dnb_pkg::ERR_PM_NAK] - nak0[1]
            ));
        n_join++;
        last_join = k;
      end else if (refused) begin
        rpt.check(
            henv.pltsm.n_l2_req[0] == 0 && henv.pltsm.n_l2_req[1] == 0 &&
                      env.n_err[0][dnb_pkg::ERR_PM_NAK] == nak0[0] &&
                      env.n_err[1][dnb_pkg::ERR_PM_NAK] == nak0[1] + 1,
            $sformatf(
            "%s: both in LS_L1 with RDI L2 requests %0d/%0d, ERR_PM_NAK %0d/%0d %s",
            what,
            henv.pltsm.n_l2_req[0],
            henv.pltsm.n_l2_req[1],
            env.n_err[0][dnb_pkg::ERR_PM_NAK] - nak0[0],
            env.n_err[1][dnb_pkg::ERR_PM_NAK] - nak0[1],
            "(die 1's L2 request lost?)"
            ));
        n_refuse++;
      end
      if (!joined && !refused) begin
        rpt.error($sformatf(
                  "%s: die 0 in %s, die 1 in %s after the requests",
                  what,
                  env.vif[0].lsm_state.name(),
                  env.vif[1].lsm_state.name()
                  ));
        stuck = 1'b1;
        return;
      end
      pm_exit_all(joined, what);
      env.allow_drop = 1'b0;
      drain(what);
    end
    rpt.check(n_join > 0 && n_refuse > 0, $sformatf(
              "%s: over %0d offsets %0d joined and %0d refused (want both outcomes)",
              name,
              n_join + n_refuse,
              n_join,
              n_refuse
              ));
    $display("MEASURED adapter_hang %s_pm_sweep_joined %0d %s", name, n_join,
             $sformatf("(of %0d offsets before die 1 was in LS_L1; last joined at %0d; %0d %s)",
                       n_join + n_refuse, last_join, n_refuse, "ended in LS_L1 (refusal checked)"));
  endtask

  // ---------------------------------------------------------------------------------------
  task automatic ph_ctrl_mod();
    int unsigned n;
    int unsigned m0;
    int unsigned p0;
    int unsigned e0;
    bit          ok;
    rpt.check(exp_fmt != dnb_pkg::FMT_RAW, $sformatf("%s: ctrl_mod needs a CRC format", name));
    p0 = cnt(0, dnb_pkg::CNT_PROTO_DROP);
    e0 = env.n_err[0][dnb_pkg::ERR_PROTO];
    m0 = henv.n_ctrl_mod;
    henv.ctrl_die = 1;
    henv.ctrl_mod = ctrl_mod;
    set_traffic(0, 100, 100, 100, 20);
    env.drv[1].enabled  = 1'b0;
    env.rcv[1].free_pct = 3;
    env.rcv[1].free_max = 1;
    cycles(1500);
    env.drv[0].enabled = 1'b0;
    env.rcv[1].free_pct = 100;
    env.rcv[1].free_max = 16;
    n = 0;
    ok = 1'b0;
    while (!ok && n < 5000) begin
      cycles(1);
      n++;
      ok = !env.drv[0].busy() && env.sb[0].outstanding() == 0 && env.rcv[1].empty() &&
          env.drv[0].credits_full() && env.vif[0].adp_retry_used == 0;
    end
    rpt.check(ok, $sformatf(
              "%s: ctrl_mod %0d: after %0d cycles die 0 has credits %0d/%0d/%0d, %s %0d",
              name,
              ctrl_mod,
              n,
              env.drv[0].credits[0],
              env.drv[0].credits[1],
              env.drv[0].credits[2],
              "retry buffer",
              env.vif[0].adp_retry_used
              ));
    rpt.check(
        henv.n_ctrl_mod - m0 > 10, $sformatf(
        "%s: ctrl_mod %0d: only %0d CTRL flits rewritten", name, ctrl_mod, henv.n_ctrl_mod - m0));
    rpt.check(cnt(0, dnb_pkg::CNT_PROTO_DROP) == p0 && env.n_err[0][dnb_pkg::ERR_PROTO] == e0,
              $sformatf(
              "%s: ctrl_mod %0d: die 0 counted %0d protocol drops",
              name,
              ctrl_mod,
              cnt(
                  0, dnb_pkg::CNT_PROTO_DROP
              ) - p0
              ));
    $display("MEASURED adapter_hang %s_ctrl_mod%0d_settle_cycles %0d%s %s", name, ctrl_mod, n,
             ok ? "" : "+",
             $sformatf(
                 "(die 1 frees all, to die 0's credits full and retry buffer empty; %0d CTRL %s)",
                 henv.n_ctrl_mod - m0, "flits rewritten"));
    henv.ctrl_mod = 0;
    drain("ctrl_mod");
  endtask

  task automatic run();
    bring_up();
    for (int d = 0; d < 2; d++) set_traffic(d, 60, 60, 60, 30);
    cycles(400);
    drain("warm-up");
    case (hang)
      "starve":       ph_starve();
      "retrain_acks": ph_retrain_acks();
      "pm_drain":     ph_pm_drain();
      "pm_l1l2":      ph_pm_l1l2();
      "pm_sweep":     ph_pm_sweep();
      "ctrl_mod":     ph_ctrl_mod();
      default:        rpt.error($sformatf("%s: unknown +hang=%s", name, hang));
    endcase
    if (stuck) rpt.error($sformatf("%s: %s: a die hangs; final traffic phase skipped", name, hang));
    else traffic_and_drain("final");
  endtask
endclass
