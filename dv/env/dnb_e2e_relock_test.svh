// dnb_e2e_relock_test: a rate change waiting out a PLL relock delay, and a sideband message
// ahead of the partner's state (part of dnb_env_pkg). The PLL models relock 3,000 cycles
// (die A) and 6,000 cycles (die B) after a rate change, longer than RELOCK (1,000 cycles at
// reset): training changes the rate from the reset rate to the agreed one, so each LTSM must
// wait for its PLL's lock, not only its relock timer, before the mainband is used (sideband
// B to A delayed 60 sideband cycles, A to B 4). Then die A requests a retrain under traffic:
// its RETRAIN request reaches die B in ACTIVE, a state that does not take it, so die B must
// hold it until it leaves ACTIVE for RETRAIN (a sideband message ahead of the partner's
// state). Checked: the rate changed, each die stayed at least its PLL's relock time in MB_CAL,
// die B held a training message for a later state (probe of the LTSM's hold), the links come
// back and all traffic is delivered.
class dnb_e2e_relock_test #(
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
  virtual task body();
    longint unsigned t_cal[2];
    longint unsigned t_next[2];
    int unsigned waited;
    bit [31:0] st;
    int unsigned held[2] = '{0, 0};
    pll_cfg[0].relock_cycles = 3000;
    pll_cfg[1].relock_cycles = 6000;
    sb_cfg[1].delay = 60;
    fork
      forever begin
        @(posedge ctrl.clk_i);
        for (int d = 0; d < 2; d++) if (env.probe[d].train_held) held[d]++;
      end
    join_none
    t_cal  = '{0, 0};
    t_next = '{0, 0};
    set_backpressure(70, 25);
    for (int d = 0; d < 2; d++) begin
      automatic int dd = d;
      fork
        begin
          // Only the training after the reset counts: before it, the state register holds a
          // random initial value (+verilator+rand+reset+2) that may read as MB_CAL.
          wait (ctrl.rst_n === 1'b0);
          wait (ctrl.rst_n === 1'b1);
          wait (env.probe[dd].ltsm_state == dnb_pkg::LT_MB_CAL);
          t_cal[dd] = lcyc;
          wait (env.probe[dd].ltsm_state != dnb_pkg::LT_MB_CAL);
          t_next[dd] = lcyc;
        end
      join_none
    end
    reset_and_train();
    rpt.info($sformatf(
             "relock wait: die A %0d cycles, die B %0d cycles; A left at %0d, B at %0d",
             t_next[0] - t_cal[0],
             t_next[1] - t_cal[1],
             t_next[0],
             t_next[1]
             ));
    rpt.check(t_next[0] - t_cal[0] >= 3000, "die A did not wait for its PLL relock");
    rpt.check(t_next[1] - t_cal[1] >= 6000, "die B did not wait for its PLL relock");
    rd(0, "STATUS", st);
    rpt.check(fget("STATUS", "RATE", st) != 0, "the rate never changed from the reset rate");
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(1000);
    held = '{0, 0};
    wr(0, "CMD", fval("CMD", "RETRAIN", 1));
    waited = 0;
    while (env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE && waited < 100000) begin
      wait_lclk(1);
      waited++;
    end
    wait_links_up(100000, "after the retrain", waited);
    rpt.info($sformatf(
             "cycles with a training message held for a later state: A %0d, B %0d", held[0], held[1]
             ));
    rpt.check(held[1] > 0, "die B held no training message for a later state");
    wait_quiet(400000, "the retrain");
    traffic(n_bursts / 2, "after the retrain");
  endtask
endclass
