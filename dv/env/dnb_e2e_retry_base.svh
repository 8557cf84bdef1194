// dnb_e2e_retry_base: helpers of the retry-engine tests at the top (part of dnb_env_pkg):
// flits corrupted on a die's RDI receive side by the bench's corrupters (dnb_e2e_rdi_corrupt,
// requested through dnb_e2e_corrupt_pkg), short writes from die A whose responses die B's SoC
// holds, the REPLAY register of either die, the count of LTSM entries to RETRAIN per die
// (from the probes), the count of LSM entries to LS_ACTIVE per die, the wait until both dies'
// LSMs have left LS_ACTIVE and returned to it, and the check that no die logged
// ERR_REPLAY_ESC since its error log was cleared. Every wait is bounded and a bound that runs
// out is a failed check.
class dnb_e2e_retry_base #(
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
  int unsigned retrains[2];  // LTSM entries to RETRAIN per die since watch_retrains() began
  int unsigned active_entries[2];  // LSM entries to LS_ACTIVE per die since watch_active()

  // Counts each die's LTSM entries to RETRAIN (link training section, state RETRAIN).
  task watch_retrains();
    dnb_pkg::ltsm_state_e q[2];
    retrains = '{0, 0};
    for (int d = 0; d < 2; d++) q[d] = env.probe[d].ltsm_state;
    forever begin
      @(posedge ctrl.clk_i);
      for (int d = 0; d < 2; d++) begin
        if (env.probe[d].ltsm_state == dnb_pkg::LT_RETRAIN && q[d] != dnb_pkg::LT_RETRAIN) begin
          retrains[d]++;
        end
        q[d] = env.probe[d].ltsm_state;
      end
    end
  endtask

  // Counts each die's LSM entries to LS_ACTIVE (a test may set active_entries to zero).
  task watch_active();
    dnb_pkg::lsm_state_e q[2];
    active_entries = '{0, 0};
    for (int d = 0; d < 2; d++) q[d] = env.probe[d].lsm_state;
    forever begin
      @(posedge ctrl.clk_i);
      for (int d = 0; d < 2; d++) begin
        if (env.probe[d].lsm_state == dnb_pkg::LS_ACTIVE && q[d] != dnb_pkg::LS_ACTIVE) begin
          active_entries[d]++;
        end
        q[d] = env.probe[d].lsm_state;
      end
    end
  endtask

  // Clears INT_STATUS and ERR_FIRST on both dies.
  task clear_errors();
    for (int d = 0; d < 2; d++) begin
      wr(d, "INT_STATUS", 32'hFFFF_FFFF);
      wr(d, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
    end
  endtask

  // No die logged ERR_REPLAY_ESC since clear_errors(): INT_STATUS.REPLAY_ESC clear and
  // ERR_FIRST not holding it (ERR_FIRST may hold another error, such as a CRC error).
  task check_no_escalation(string what);
    bit [31:0] st;
    bit [31:0] ef;
    for (int d = 0; d < 2; d++) begin
      rd(d, "INT_STATUS", st);
      rd(d, "ERR_FIRST", ef);
      rpt.info($sformatf(
               "%s: die %s INT_STATUS 0x%08h, ERR_FIRST 0x%08h", what, (d == 0) ? "A" : "B", st, ef
               ));
      rpt.check(
          fget("INT_STATUS", "REPLAY_ESC", st) == 0, $sformatf(
          "%s: die %s logged ERR_REPLAY_ESC (INT_STATUS 0x%08h)", what, (d == 0) ? "A" : "B", st));
      rpt.check(!(fget("ERR_FIRST", "VALID", ef) != 0 && fget("ERR_FIRST", "CODE", ef
                ) == 32'(dnb_pkg::ERR_REPLAY_ESC)), $sformatf(
                "%s: die %s ERR_FIRST holds ERR_REPLAY_ESC (0x%08h)", what, (d == 0) ? "A" : "B", ef
                ));
    end
  endtask

  // Asks for the next flit of kind k that die d receives to be corrupted and waits up to
  // max_cycles for it; returns the link cycle of the corruption (0: none made).
  task corrupt(int unsigned d, dnb_e2e_corrupt_pkg::kind_e k, int unsigned max_cycles,
               output longint unsigned at);
    int unsigned n0 = dnb_e2e_corrupt_pkg::done[d][k];
    int unsigned waited = 0;
    dnb_e2e_corrupt_pkg::req[d][k] = n0 + 1;
    while (dnb_e2e_corrupt_pkg::done[d][k] == n0 && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    at = (dnb_e2e_corrupt_pkg::done[d][k] != n0) ? lcyc : 0;
    rpt.check(at != 0, $sformatf(
              "no %s flit reached die %s to be corrupted within %0d cycles",
              k.name(),
              (d == 0) ? "A" : "B",
              max_cycles
              ));
    // A request that was not met is withdrawn, so that it does not strike later.
    dnb_e2e_corrupt_pkg::req[d][k] = dnb_e2e_corrupt_pkg::done[d][k];
    if (at != 0)
      rpt.info($sformatf(
               "%s flit to die %s corrupted at cycle %0d", k.name(), (d == 0) ? "A" : "B", at));
  endtask

  // Die A sends n single-beat writes (IDs 0 .. n-1); die B's SoC takes them and holds its
  // responses until release_stalls(), so no DATA flit goes from die B to die A meanwhile.
  function void short_writes(int unsigned n);
    env.sub_drv[1].hold_until = '1;
    for (int unsigned i = 0; i < n; i++) begin
      env.mgr_drv[0].send(
          env.seq[0].make(
          1, MAX_ID_BITS'(i), MAX_ADDR_BITS'(i * 4096), 8'd0, 3'($clog2(DW / 8)), BURST_INCR));
    end
  endfunction

  // Die A's writes have all reached die B's manager port (the reference model holds none
  // waiting for the destination) and n of them were taken since n0 (the model's count).
  function bit writes_delivered(int unsigned n0, int unsigned n);
    return env.sb[0].model.n_wr - n0 == n && env.sb[0].model.wr_to_dst.size() == 0;
  endfunction

  // Waits up to max_cycles for writes_delivered(); returns the cycles waited.
  task wait_delivered(int unsigned n0, int unsigned n, int unsigned max_cycles, string what,
                      output int unsigned waited);
    waited = 0;
    while (!writes_delivered(
        n0, n
    ) && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(writes_delivered(n0, n), $sformatf(
              "%s: %0d of %0d writes of die A taken, %0d not delivered to die B %0d cycles on",
              what,
              env.sb[0].model.n_wr - n0,
              n,
              env.sb[0].model.wr_to_dst.size(),
              max_cycles
              ));
  endtask

  // REPLAY of die d: REPLAY_TIMEOUT and REPLAY_MAX.
  task set_replay(int unsigned d, int unsigned timeout, int unsigned max);
    wr(d, "REPLAY", fval("REPLAY", "REPLAY_TIMEOUT", timeout) | fval("REPLAY", "REPLAY_MAX", max));
  endtask

  // Both retry buffers empty: the design's occupancy (STATUS.RETRY_USED's source) and the retry
  // monitor's unacknowledged DATA flits, from the RDI flit logs alone.
  function bit buffers_empty();
    return env.probe[0].retry_used == 0 && env.probe[1].retry_used == 0 &&
        env.probe[0].mon_unacked == 0 && env.probe[1].mon_unacked == 0;
  endfunction

  // After a retrain request: waits until both LSMs have left LS_ACTIVE and then until both are
  // in it again, each wait at most max_cycles; t0 is the cycle in which the later die entered
  // LS_ACTIVE (0 if they did not).
  task wait_retrained(int unsigned max_cycles, string what, output longint unsigned t0);
    bit left[2] = '{0, 0};
    int unsigned waited = 0;
    t0 = 0;
    while (!(left[0] && left[1]) && waited < max_cycles) begin
      for (int d = 0; d < 2; d++) if (env.probe[d].lsm_state != dnb_pkg::LS_ACTIVE) left[d] = 1;
      wait_lclk(1);
      waited++;
    end
    rpt.check(left[0] && left[1], $sformatf(
              "%s: LSM of die %s never left LS_ACTIVE", what, left[0] ? "B" : "A"));
    waited = 0;
    while (!(env.probe[0].lsm_state == dnb_pkg::LS_ACTIVE &&
             env.probe[1].lsm_state == dnb_pkg::LS_ACTIVE) && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(
        env.probe[0].lsm_state == dnb_pkg::LS_ACTIVE &&
              env.probe[1].lsm_state == dnb_pkg::LS_ACTIVE,
        $sformatf(
        "%s: LSMs not back in LS_ACTIVE within %0d cycles (%s / %s)",
        what,
        max_cycles,
        env.probe[0].lsm_state.name(),
        env.probe[1].lsm_state.name()
        ));
    if (env.probe[0].lsm_state == dnb_pkg::LS_ACTIVE &&
        env.probe[1].lsm_state == dnb_pkg::LS_ACTIVE) begin
      t0 = lcyc;
    end
  endtask
endclass
