// dnb_e2e_word_gap_test: receive words lost on the wire in ACTIVE (part of dnb_env_pkg).
// Register reset values on both dies. Random writes, reads and stream packets both ways; once
// both dies have DATA flits unacknowledged (retry monitor: requests in flight both ways), the
// front end delivers no word of module 0 towards die A for +gap link cycles (default 9): the
// channel model's drop_cycles, rx_word_valid low, the words lost, not delayed. By the adapter
// section (RX gearbox, retry engine) die A drops the flit cut short, marks the next one bad
// and naks, and die B's replay realigns it. Checked:
//  - the channel lost one word per cycle of the gap (the link sends a word every cycle);
//  - die B replayed once and die A not at all (CNT_REPLAY +1 / +0): die A's one nak, raised
//    by the marked flit, and no nak again before the round trip; the replay start, marked
//    by die A's realigning gearbox, is taken (adapter section, retry receive);
//  - no ERR_REPLAY_ESC on either die (INT_STATUS.REPLAY_ESC, ERR_FIRST; cleared before);
//  - no retrain: no LTSM entry to RETRAIN, CNT_RETRAIN unchanged and no LSM entry to
//    LS_ACTIVE on either die, up to OBSERVE_CYCLES after the traffic drained;
//  - every request answered once with its data as the reference model predicts
//    (scoreboard), drained within DRAIN_CYCLES.
// Every wait is bounded; a time-out fails.
class dnb_e2e_word_gap_test #(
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
  localparam int unsigned DRAIN_CYCLES = 200000;
  localparam int unsigned FLIGHT_CYCLES = 20000;  // bound of the wait for flits in flight
  localparam int unsigned CHAN_B_TO_A = 1;  // lane_cfg index of the channel towards die A

  virtual task body();
    int unsigned gap;
    int unsigned waited;
    int unsigned dropped0;
    bit [31:0] cnt0[2];
    bit [31:0] cnt_end[2];
    bit [31:0] rep0[2];
    bit [31:0] rep_end[2];
    bit [31:0] crc0[2];
    bit [31:0] crc_end[2];
    longint unsigned t_gap;
    if (!$value$plusargs("gap=%d", gap)) gap = 9;
    set_backpressure(100, 0);
    reset_and_train();
    fork
      watch_retrains();
      watch_active();
    join_none
    wait_lclk(1000);
    clear_errors();
    for (int d = 0; d < 2; d++) begin
      rd(d, "CNT_RETRAIN", cnt0[d]);
      rd(d, "CNT_REPLAY", rep0[d]);
      rd(d, "CNT_CRC_ERR", crc0[d]);
    end
    active_entries = '{0, 0};
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    // Requests in flight both ways: DATA flits unacknowledged on both dies.
    waited = 0;
    while (!(env.probe[0].mon_unacked != 0 && env.probe[1].mon_unacked != 0) &&
           waited < FLIGHT_CYCLES) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.probe[0].mon_unacked != 0 && env.probe[1].mon_unacked != 0, $sformatf(
              "no DATA flits in flight both ways within %0d cycles (%0d / %0d unacknowledged)",
              FLIGHT_CYCLES,
              env.probe[0].mon_unacked,
              env.probe[1].mon_unacked
              ));
    if (rpt.errors != 0) return;
    dropped0 = lane_cfg[CHAN_B_TO_A].words_dropped[0];
    lane_cfg[CHAN_B_TO_A].drop_cycles[0] = gap;
    t_gap = lcyc;
    rpt.info($sformatf(
             "cycle %0d: %0d cycles without receive words towards die A, %0d / %0d DATA flits %s",
             t_gap,
             gap,
             env.probe[0].mon_unacked,
             env.probe[1].mon_unacked,
             "unacknowledged (die A / die B)"
             ));
    wait_lclk(gap + 2);
    rpt.check(
        lane_cfg[CHAN_B_TO_A].drop_cycles[0] == 0 &&
                  lane_cfg[CHAN_B_TO_A].words_dropped[0] - dropped0 == gap,
        $sformatf(
        "the channel lost %0d words in the gap of %0d cycles (%0d cycles left)",
        lane_cfg[CHAN_B_TO_A].words_dropped[0] - dropped0,
        gap,
        lane_cfg[CHAN_B_TO_A].drop_cycles[0]
        ));
    wait_quiet(DRAIN_CYCLES, "traffic across the lost words");
    rpt.info($sformatf("traffic drained %0d cycles after the gap", lcyc - t_gap));
    wait_lclk(OBSERVE_CYCLES);
    for (int d = 0; d < 2; d++) begin
      rd(d, "CNT_RETRAIN", cnt_end[d]);
      rd(d, "CNT_REPLAY", rep_end[d]);
      rd(d, "CNT_CRC_ERR", crc_end[d]);
    end
    rpt.info($sformatf(
             {
               "after the gap: CNT_REPLAY +%0d / +%0d, CNT_CRC_ERR +%0d / +%0d, CNT_RETRAIN ",
               "+%0d / +%0d, LTSM entries to RETRAIN %0d / %0d, LSM entries to LS_ACTIVE ",
               "%0d / %0d (die A / die B)"
             },
             rep_end[0] - rep0[0],
             rep_end[1] - rep0[1],
             crc_end[0] - crc0[0],
             crc_end[1] - crc0[1],
             cnt_end[0] - cnt0[0],
             cnt_end[1] - cnt0[1],
             retrains[0],
             retrains[1],
             active_entries[0],
             active_entries[1]
             ));
    rpt.check(rep_end[1] - rep0[1] == 1 && rep_end[0] == rep0[0], $sformatf(
              "lost words towards die A: CNT_REPLAY +%0d / +%0d (die A / die B), +0 / +1 expected",
              rep_end[0] - rep0[0],
              rep_end[1] - rep0[1]
              ));
    for (int d = 0; d < 2; d++) begin
      string die = (d == 0) ? "A" : "B";
      rpt.check(retrains[d] == 0 && cnt_end[d] == cnt0[d] && active_entries[d] == 0, $sformatf(
                {
                  "lost words: die %s retrained (LTSM entries to RETRAIN %0d, CNT_RETRAIN ",
                  "+%0d, LSM entries to LS_ACTIVE %0d), none expected"
                },
                die,
                retrains[d],
                cnt_end[d] - cnt0[d],
                active_entries[d]
                ));
    end
    check_no_escalation("lost words");
  endtask
endclass
