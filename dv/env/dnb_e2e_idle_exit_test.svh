// dnb_e2e_idle_exit_test: the return to ACTIVE after a retrain or an L1 exit on an idle link
// that sends IDLE flits back to back (part of dnb_env_pkg). Register reset values on both dies
// except CTRL.IDLE_FILL set and REPLAY_MAX +replay_max (default 1; registers section: 1 to 15
// legal). A few requests each way, all answered, both retry buffers empty; then +event=retrain
// (default): CMD.RETRAIN on die A, or +event=l1: CMD.PM_L1 on die A and, once both dies are
// in L1, CMD.PM_EXIT on die +exit_die (default 1, die B). The dies leave LINKINIT at the
// times the bench's sideband gives them (adapter section, asymmetric exit from a retrain).
// Checked, from the event up to OBSERVE_CYCLES after the later die's return to LS_ACTIVE:
//  - each die's LSM enters LS_ACTIVE exactly once, and no LTSM enters RETRAIN after it;
//  - CNT_RETRAIN of each die one above its value before the event for the retrain (equal to
//    it for the L1 exit, whose LTSM does not pass RETRAIN) at the return, and unchanged
//    OBSERVE_CYCLES later;
//  - no ERR_REPLAY_ESC on either die (INT_STATUS.REPLAY_ESC, ERR_FIRST; cleared before);
//  - CNT_REPLAY of each die one above its value before the event OBSERVE_CYCLES after the
//    return: the retrain's own replay, counted once (its repeat at the partner's first flit
//    is not counted; adapter section, hold after a retrain), and no other replay;
// then random traffic both ways, delivered and answered once as the reference model
// predicts (scoreboard) within its bound. Every wait is bounded; a time-out fails.
class dnb_e2e_idle_exit_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_retry_base #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  localparam int unsigned OBSERVE_CYCLES = 8000;
  localparam int unsigned N_REQ = 4;  // requests of each kind per die before the event
  localparam int unsigned EVENT_CYCLES = 100000;  // bound of each wait of the event

  // Reads register r of both dies.
  task rd_both(string r, output bit [31:0] v[2]);
    for (int d = 0; d < 2; d++) rd(d, r, v[d]);
  endtask

  virtual task body();
    string ev;
    int unsigned rmax;
    int unsigned exit_die;
    int unsigned waited;
    int unsigned exp_retrain;
    int unsigned r_at[2];
    bit [31:0] v;
    bit [31:0] cnt0[2];
    bit [31:0] cnt_at[2];
    bit [31:0] cnt_end[2];
    bit [31:0] crc0[2];
    bit [31:0] crc_end[2];
    bit [31:0] rep0[2];
    bit [31:0] rep_end[2];
    longint unsigned t_ev;
    longint unsigned t_ret;
    bit ok;
    if (!$value$plusargs("event=%s", ev)) ev = "retrain";
    if (!$value$plusargs("replay_max=%d", rmax)) rmax = 1;
    if (!$value$plusargs("exit_die=%d", exit_die)) exit_die = 1;
    if ((ev != "retrain" && ev != "l1") || exit_die > 1) begin
      rpt.error($sformatf("unknown +event=%s or +exit_die=%0d", ev, exit_die));
      return;
    end
    exp_retrain = (ev == "retrain") ? 1 : 0;
    set_backpressure(100, 0);
    reset_and_train();
    for (int d = 0; d < 2; d++) begin
      rd(d, "CTRL", v);
      wr(d, "CTRL", v | fval("CTRL", "IDLE_FILL", 1));
      rd_field(d, "REPLAY", "REPLAY_TIMEOUT", v);
      set_replay(d, v, rmax);
    end
    rpt.info($sformatf("both dies: CTRL.IDLE_FILL 1, REPLAY_MAX %0d; event %s", rmax, ev));
    fork
      watch_retrains();
      watch_active();
    join_none
    for (int d = 0; d < 2; d++) queue_random(d, N_REQ, N_REQ, 0);
    wait_quiet(EVENT_CYCLES, "requests before the event");
    waited = 0;
    while (!buffers_empty() && waited < EVENT_CYCLES) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(buffers_empty(), $sformatf(
              "retry buffers %0d / %0d not empty on the idle link",
              env.probe[0].retry_used,
              env.probe[1].retry_used
              ));
    wait_lclk(1000);
    if (rpt.errors != 0) return;
    clear_errors();
    rd_both("CNT_RETRAIN", cnt0);
    rd_both("CNT_CRC_ERR", crc0);
    rd_both("CNT_REPLAY", rep0);
    active_entries = '{0, 0};
    t_ev = lcyc;
    if (ev == "retrain") begin
      wr(0, "CMD", fval("CMD", "RETRAIN", 1));
      wait_retrained(EVENT_CYCLES, "CMD.RETRAIN", t_ret);
      ok = t_ret != 0;
    end else begin
      wr(0, "CMD", fval("CMD", "PM_L1", 1));
      wait_both(dnb_pkg::LS_L1, EVENT_CYCLES, "CMD.PM_L1", ok);
      if (ok) begin
        wait_lclk(500);
        active_entries = '{0, 0};
        t_ev = lcyc;
        wr(exit_die, "CMD", fval("CMD", "PM_EXIT", 1));
        wait_both(dnb_pkg::LS_ACTIVE, EVENT_CYCLES, "CMD.PM_EXIT", ok);
        t_ret = lcyc;
      end
    end
    if (!ok) return;
    r_at = retrains;
    rd_both("CNT_RETRAIN", cnt_at);
    rpt.info($sformatf(
             "%s at cycle %0d: both LSMs in LS_ACTIVE at %0d; CNT_RETRAIN %0d / %0d there",
             ev,
             t_ev,
             t_ret,
             cnt_at[0],
             cnt_at[1]
             ));
    if (lcyc < t_ret + 64'(OBSERVE_CYCLES)) wait_lclk(32'(t_ret + 64'(OBSERVE_CYCLES) - lcyc));
    rd_both("CNT_RETRAIN", cnt_end);
    rd_both("CNT_CRC_ERR", crc_end);
    rd_both("CNT_REPLAY", rep_end);
    rpt.info($sformatf(
             {
               "%0d cycles after the return: LSM entries to LS_ACTIVE %0d / %0d since the ",
               "event, LTSM entries to RETRAIN %0d / %0d after the return, CNT_RETRAIN +%0d / ",
               "+%0d, CNT_REPLAY +%0d / +%0d, CNT_CRC_ERR +%0d / +%0d (die A / die B)"
             },
             OBSERVE_CYCLES,
             active_entries[0],
             active_entries[1],
             retrains[0] - r_at[0],
             retrains[1] - r_at[1],
             cnt_end[0] - cnt0[0],
             cnt_end[1] - cnt0[1],
             rep_end[0] - rep0[0],
             rep_end[1] - rep0[1],
             crc_end[0] - crc0[0],
             crc_end[1] - crc0[1]
             ));
    for (int d = 0; d < 2; d++) begin
      string die = (d == 0) ? "A" : "B";
      rpt.check(active_entries[d] == 1, $sformatf(
                "%s: die %s's LSM entered LS_ACTIVE %0d times in %0d cycles, once expected",
                ev,
                die,
                active_entries[d],
                OBSERVE_CYCLES
                ));
      rpt.check(retrains[d] == r_at[d], $sformatf(
                "%s: die %s's LTSM entered RETRAIN %0d times in the %0d cycles after the return",
                ev,
                die,
                retrains[d] - r_at[d],
                OBSERVE_CYCLES
                ));
      rpt.check(cnt_at[d] - cnt0[d] == exp_retrain, $sformatf(
                "%s: die %s CNT_RETRAIN +%0d at the return, +%0d expected",
                ev,
                die,
                cnt_at[d] - cnt0[d],
                exp_retrain
                ));
      rpt.check(rep_end[d] - rep0[d] == 1, $sformatf(
                "%s: die %s CNT_REPLAY +%0d in the %0d cycles after the event, +1 expected",
                ev,
                die,
                rep_end[d] - rep0[d],
                OBSERVE_CYCLES
                ));
      rpt.check(cnt_end[d] == cnt_at[d], $sformatf(
                "%s: die %s CNT_RETRAIN moved by %0d in the %0d cycles after the return",
                ev,
                die,
                cnt_end[d] - cnt_at[d],
                OBSERVE_CYCLES
                ));
    end
    check_no_escalation(ev);
    traffic(n_bursts, {ev, ": traffic after the return"}, 200000);
  endtask
endclass
