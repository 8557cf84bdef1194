// dnb_e2e_pm_test: power management L1 and L2 at the top (part of dnb_env_pkg). Die A sends
// a burst of writes and, as soon as it has unacknowledged flits, writes CMD.PM_L1: the test
// checks that the LSM stays in ACTIVE until every flit is acknowledged, and that one was not
// at the request (the wait happened). Unacknowledged flits are counted by the retry monitor
// from the RDI flit logs alone (dnb_e2e_retry_mon), not from the design's retry buffer. Then
// both dies show L1 in STATUS (LTSM and LSM, link up), CMD.PM_EXIT on die B (the partner of
// the requester) brings both back to ACTIVE, and random traffic flows. Then L2 from die A
// the same way: STATUS shows L2 and the link down on both dies, INT_STATUS.LINK_DOWN is set,
// writes not yet delivered are answered with SLVERR, CMD.PM_EXIT on both dies trains the link
// again, and traffic flows after it.
class dnb_e2e_pm_test #(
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
  // Requests PM on die d after a burst of writes, waits for the LSM to leave ACTIVE and
  // checks that it left only after every flit it sent was acknowledged (retry monitor).
  task pm_enter(int unsigned d, bit l2, string what);
    longint unsigned t_req;
    longint unsigned t_empty;
    longint unsigned t_enter;
    int unsigned used_at_req;
    int unsigned waited;
    bit [31:0] st;
    for (int unsigned i = 0; i < 8; i++) env.mgr_drv[d].send(env.seq[d].next(1));
    waited = 0;
    while (env.probe[d].mon_unacked == 0 && waited < 2000) begin
      wait_lclk(1);
      waited++;
    end
    rd(d, "STATUS", st);
    rpt.info($sformatf(
             "%s: STATUS.RETRY_USED %0d before the request", what, fget("STATUS", "RETRY_USED", st)
             ));
    wr(d, "CMD", l2 ? fval("CMD", "PM_L2", 1) : fval("CMD", "PM_L1", 1));
    t_req = lcyc;
    used_at_req = env.probe[d].mon_unacked;
    t_empty = 0;
    waited = 0;
    while (env.probe[d].lsm_state == dnb_pkg::LS_ACTIVE && waited < 100000) begin
      if (env.probe[d].mon_unacked == 0 && t_empty == 0) t_empty = lcyc;
      if (env.probe[d].mon_unacked != 0) t_empty = 0;
      wait_lclk(1);
      waited++;
    end
    t_enter = lcyc;
    rpt.check(env.probe[d].lsm_state != dnb_pkg::LS_ACTIVE, $sformatf(
              "%s: die %0d still ACTIVE %0d cycles after the PM request", what, d, waited));
    rpt.check(used_at_req > 0, $sformatf(
              "%s: every flit was acknowledged at the request (nothing to wait for)", what));
    rpt.check(t_empty != 0 && t_empty <= t_enter, $sformatf(
              "%s: PM entry began with flits unacknowledged", what));
    rpt.info($sformatf(
             {
               "%s: request with %0d flits unacknowledged; all acknowledged %0d cycles later, ",
               "ACTIVE left %0d cycles after the request"
             },
             what,
             used_at_req,
             t_empty - t_req,
             t_enter - t_req
             ));
  endtask

  // STATUS of both dies shows the LTSM and LSM states and the link-up bit.
  task status_check(dnb_pkg::ltsm_state_e lt, dnb_pkg::lsm_state_e ls, bit up, string what);
    bit [31:0] st;
    int unsigned waited = 0;
    for (int d = 0; d < 2; d++) begin
      do begin
        rd(d, "STATUS", st);
        waited++;
      end while ((fget(
          "STATUS", "LTSM_STATE", st
      ) != lt || fget(
          "STATUS", "LSM_STATE", st
      ) != ls) && waited < 2000);
      rpt.check(fget("STATUS", "LTSM_STATE", st) == lt && fget("STATUS", "LSM_STATE", st
                ) == ls && fget("STATUS", "LINK_UP", st) == up, $sformatf(
                "%s: die %0d STATUS LTSM %0d LSM %0d link up %0d, expected %s %s %0b",
                what,
                d,
                fget(
                    "STATUS", "LTSM_STATE", st
                ),
                fget(
                    "STATUS", "LSM_STATE", st
                ),
                fget(
                    "STATUS", "LINK_UP", st
                ),
                lt.name(),
                ls.name(),
                up
                ));
    end
  endtask

  virtual task body();
    bit [31:0] v;
    int unsigned waited;
    set_backpressure(100, 0);
    reset_and_train();
    traffic(n_bursts / 4, "before L1");
    // L1.
    pm_enter(0, 0, "L1");
    status_check(dnb_pkg::LT_L1, dnb_pkg::LS_L1, 1, "in L1");
    wr(1, "CMD", fval("CMD", "PM_EXIT", 1));
    wait_links_up(100000, "L1 exit", waited);
    status_check(dnb_pkg::LT_ACTIVE, dnb_pkg::LS_ACTIVE, 1, "after L1 exit");
    wait_quiet(100000, "the burst before L1");
    traffic(n_bursts / 2, "after L1");
    // L2.
    wr(0, "INT_STATUS", 32'hFFFF_FFFF);
    wr(1, "INT_STATUS", 32'hFFFF_FFFF);
    // Writes of the burst not yet packed when L2 is entered are answered with SLVERR (the
    // link goes down), those already delivered with their destination's answer.
    env.sb[0].model.link_lost = 1;
    pm_enter(0, 1, "L2");
    status_check(dnb_pkg::LT_L2, dnb_pkg::LS_L2, 0, "in L2");
    for (int d = 0; d < 2; d++) begin
      rd(d, "INT_STATUS", v);
      rpt.check(fget("INT_STATUS", "LINK_DOWN", v) != 0, $sformatf(
                "die %0d: INT_STATUS.LINK_DOWN not set in L2 (0x%08h)", d, v));
    end
    wait_quiet(100000, "the burst before L2");
    release_stalls();
    env.sb[0].model.link_lost = 0;
    wr(0, "CMD", fval("CMD", "PM_EXIT", 1));
    wr(1, "CMD", fval("CMD", "PM_EXIT", 1));
    wait_links_up(400000, "L2 exit", waited);
    rpt.info($sformatf("L2 exit: links up %0d cycles after PM_EXIT", waited));
    status_check(dnb_pkg::LT_ACTIVE, dnb_pkg::LS_ACTIVE, 1, "after L2 exit");
    traffic(n_bursts / 2, "after L2");
  endtask
endclass
