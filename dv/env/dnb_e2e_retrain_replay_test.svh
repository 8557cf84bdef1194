// dnb_e2e_retrain_replay_test: a retrain while die B waits in its error state for a replay
// start (part of dnb_env_pkg). Die B's SoC holds its responses, so die B sends no DATA flit;
// die A sends four single-beat writes, and the first DATA flit die B receives is corrupted on
// its RDI receive side (dnb_e2e_rdi_corrupt): die B enters its error state and naks.
//  - Default (REPLAY_MAX at its reset value, 4): the replay-start CTRL flit that answers the
//    nak is corrupted too, so die B stays in its error state, and CMD.RETRAIN on die A then
//    retrains the link. The two dies leave the retrain at different times (adapter section,
//    retry engine, asymmetric exit). Checked against the adapter section's bound after a
//    retrain: both retry buffers empty (the design's occupancy and the retry monitor's
//    unacknowledged flits, dnb_e2e_retry_mon) by t0 + 2 x (3 + L) + (RETRY_DEPTH + 4) x F +
//    ACK_TIMEOUT, t0 the cycle the later die entered LS_ACTIVE, L = 13 (the section's one-way
//    latency with the performance section's budget), F the chunk time of a flit (68 bytes on
//    16-byte chunks: 4.25 cycles), RETRY_DEPTH from CAP1 and ACK_TIMEOUT from ACK_TMR.
//  - +replay_max=N (N > 0) on die A, with only the DATA flit corrupted and no CMD.RETRAIN: the
//    nak's replay may escalate to a retrain (REPLAY_MAX replays without ack progress), and the
//    replay after it must deliver the writes: at most one retrain per die for the one corrupted
//    flit, counted over OBSERVE_CYCLES from the corruption.
// Both: the four writes reach die B's manager port as sent (reference model) within the
// bound of the run, and once die B's SoC answers, every write is answered once; random
// traffic after it.
class dnb_e2e_retrain_replay_test #(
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
  localparam int unsigned L_CYCLES = 13;  // adapter section: 2 + 9 + 2
  localparam int unsigned OBSERVE_CYCLES = 20000;

  virtual task body();
    bit [31:0] v;
    int unsigned rmax;
    int unsigned depth;
    int unsigned ack_to[2];
    int unsigned flit_q4;  // flit time F in quarter cycles
    int unsigned bound;
    int unsigned waited;
    int unsigned n0;
    longint unsigned t_bad;
    longint unsigned t_rs;
    longint unsigned t0;
    bit esc;
    esc = $value$plusargs("replay_max=%d", rmax);
    set_backpressure(100, 0);
    reset_and_train();
    rd_field(0, "CAP1", "RETRY_DEPTH", v);
    depth = v;
    for (int d = 0; d < 2; d++) begin
      rd_field(d, "ACK_TMR", "ACK_TIMEOUT", v);
      ack_to[d] = v;
    end
    // The chunk time of a flit: flit bytes over chunk bytes (68 over 16 at RF-control).
    flit_q4 = (raw_bytes >= 256) ? 4 : (4 * 68) / raw_bytes;
    bound = 2 * (3 + L_CYCLES) + ((depth + 4) * flit_q4 + 3) / 4 +
        ((ack_to[0] > ack_to[1]) ? ack_to[0] : ack_to[1]);
    if (esc) begin
      rd_field(0, "REPLAY", "REPLAY_TIMEOUT", v);
      set_replay(0, v, rmax);
      rpt.info($sformatf("die A: REPLAY_MAX %0d", rmax));
    end
    fork
      watch_retrains();
    join_none
    wait_lclk(2000);
    n0 = env.sb[0].model.n_wr;
    short_writes(N_WRITES);
    corrupt(1, dnb_e2e_corrupt_pkg::CK_DATA, 5000, t_bad);
    if (!esc) begin
      // The replay start answering die B's nak, then the retrain while die B is in its error
      // state (its nak timer, REPLAY_TIMEOUT/2, has not run out).
      corrupt(1, dnb_e2e_corrupt_pkg::CK_REPLAY, 2000, t_rs);
      wr(0, "CMD", fval("CMD", "RETRAIN", 1));
      wait_retrained(100000, "CMD.RETRAIN", t0);
      rpt.info($sformatf(
               "replay start corrupted at cycle %0d, both dies in LS_ACTIVE at %0d", t_rs, t0));
      waited = 0;
      while (!buffers_empty() && waited < 4 * bound + 20000) begin
        wait_lclk(1);
        waited++;
      end
      rpt.info($sformatf(
               {
                 "retry buffers empty %0d cycles after the later die entered LS_ACTIVE ",
                 "(bound %0d = 2 x (3 + %0d) + (%0d + 4) x %0d/4 + %0d)"
               },
               waited,
               bound,
               L_CYCLES,
               depth,
               flit_q4,
               ack_to[0]
               ));
      rpt.check(buffers_empty() && waited <= bound, $sformatf(
                {
                  "bound after a retrain: retry buffers %0d / %0d (monitor: %0d / %0d ",
                  "unacknowledged) %0d cycles after the later die entered LS_ACTIVE, bound %0d"
                },
                env.probe[0].retry_used,
                env.probe[1].retry_used,
                env.probe[0].mon_unacked,
                env.probe[1].mon_unacked,
                waited,
                bound
                ));
    end
    wait_delivered(n0, N_WRITES, OBSERVE_CYCLES, "the corrupted write", waited);
    if (writes_delivered(n0, N_WRITES)) begin
      rpt.info($sformatf("writes delivered %0d cycles after the corruption", lcyc - t_bad));
    end
    // Retrains counted over the observation window from the corruption.
    if (lcyc < t_bad + 64'(OBSERVE_CYCLES)) wait_lclk(32'(t_bad + 64'(OBSERVE_CYCLES) - lcyc));
    rpt.info($sformatf(
             "retrains in %0d cycles from the corruption: die A %0d, die B %0d",
             OBSERVE_CYCLES,
             retrains[0],
             retrains[1]
             ));
    rpt.check(retrains[0] <= 1 && retrains[1] <= 1, $sformatf(
              "one corrupted flit: %0d / %0d retrains (die A / die B), at most one expected",
              retrains[0],
              retrains[1]
              ));
    // A failed scenario ends here: what follows would only wait out its bounds.
    if (rpt.errors != 0) return;
    release_stalls();
    wait_quiet(100000, "the held writes");
    traffic(n_bursts, "after the corrupted write");
  endtask
endclass
