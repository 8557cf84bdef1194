// dnb_e2e_replay_timer_test: the retry engine at legal REPLAY settings that turn its timers
// off or make them shorter than the ack round trip (part of dnb_env_pkg; registers section:
// REPLAY_TIMEOUT 0 to 65,535, REPLAY_MAX 0 to 15, no other limit).
//  - +mode=lost_start (default): REPLAY_TIMEOUT 0 and REPLAY_MAX 4 on both dies. Die B's SoC
//    holds its responses (no DATA flit from die B); die A sends four single-beat writes; the
//    first DATA flit die B receives is corrupted on its RDI receive side, and then the
//    replay-start CTRL flit that answers die B's nak (dnb_e2e_rdi_corrupt). Checked: the four
//    writes reach die B's manager port as sent (reference model) within LOST_CYCLES, both
//    retry buffers then empty, and every write answered once after die B's SoC answers.
//  - +mode=short_timer: per die a REPLAY_TIMEOUT of 20 to 40 cycles and a REPLAY_MAX of 1 or
//    2 ($urandom on the run's seed), acks at their reset values, a clean channel; 30 random
//    writes and 30 random reads per die. Checked: every request answered once as the
//    reference model predicts within +quiet_max cycles (default 150,000).
// Random traffic both ways follows in both modes.
class dnb_e2e_replay_timer_test #(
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
  localparam int unsigned N_WRITES = 4;
  localparam int unsigned LOST_CYCLES = 40000;
  localparam int unsigned N_REQ = 30;

  task lost_start();
    int unsigned n0;
    int unsigned waited;
    longint unsigned t_bad;
    longint unsigned t_rs;
    for (int d = 0; d < 2; d++) set_replay(d, 0, 4);
    rpt.info("both dies: REPLAY_TIMEOUT 0, REPLAY_MAX 4");
    wait_lclk(2000);
    n0 = env.sb[0].model.n_wr;
    short_writes(N_WRITES);
    corrupt(1, dnb_e2e_corrupt_pkg::CK_DATA, 5000, t_bad);
    corrupt(1, dnb_e2e_corrupt_pkg::CK_REPLAY, 2000, t_rs);
    wait_delivered(n0, N_WRITES, LOST_CYCLES, "replay start lost at REPLAY_TIMEOUT 0", waited);
    // A failed scenario ends here: what follows would only wait out its bounds.
    if (!writes_delivered(n0, N_WRITES)) return;
    if (writes_delivered(n0, N_WRITES)) begin
      rpt.info($sformatf(
               "DATA flit corrupted at cycle %0d; writes delivered %0d cycles after %s",
               t_bad,
               lcyc - t_rs,
               "the lost replay start"
               ));
    end
    waited = 0;
    while (!buffers_empty() && waited < LOST_CYCLES) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(buffers_empty(), $sformatf(
              "REPLAY_TIMEOUT 0: retry buffers %0d / %0d (monitor %0d / %0d) after %0d cycles",
              env.probe[0].retry_used,
              env.probe[1].retry_used,
              env.probe[0].mon_unacked,
              env.probe[1].mon_unacked,
              LOST_CYCLES
              ));
    release_stalls();
    wait_quiet(100000, "the held writes");
  endtask

  task short_timer();
    int unsigned quiet_max;
    int unsigned tmo[2];
    int unsigned rmax[2];
    if (!$value$plusargs("quiet_max=%d", quiet_max)) quiet_max = 150000;
    for (int d = 0; d < 2; d++) begin
      tmo[d]  = $urandom_range(40, 20);
      rmax[d] = $urandom_range(2, 1);
      set_replay(d, tmo[d], rmax[d]);
    end
    rpt.info($sformatf(
             "REPLAY_TIMEOUT %0d / %0d, REPLAY_MAX %0d / %0d (die A / die B)",
             tmo[0],
             tmo[1],
             rmax[0],
             rmax[1]
             ));
    set_backpressure(90, 10);
    for (int d = 0; d < 2; d++) queue_random(d, N_REQ, N_REQ, 0);
    wait_quiet(quiet_max, "short replay timer");
    rpt.info($sformatf(
             "short replay timer: retrains %0d / %0d, cycle %0d", retrains[0], retrains[1], lcyc));
  endtask

  virtual task body();
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "lost_start";
    set_backpressure(100, 0);
    reset_and_train();
    fork
      watch_retrains();
    join_none
    if (mode == "lost_start") lost_start();
    else if (mode == "short_timer") short_timer();
    else rpt.error($sformatf("unknown +mode=%s", mode));
    if (rpt.errors == 0) traffic(n_bursts, {mode, ": traffic after"});
  endtask
endclass
