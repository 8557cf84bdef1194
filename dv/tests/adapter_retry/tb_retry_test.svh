// Scenarios of the retry engine test on one configuration and format, run in order on one
// environment (tb_retry_env), each ending with a drain (sources stopped, channels clean, every
// DATA flit delivered and acknowledged, both buffers empty):
//  clean       back to back both ways, no faults (latency and order checks);
//  random      segments of random offer rates, CTRL flits, backpressure, delays and faults
//              (CRC-field drops, payload corruption, 256B flit removal) in both directions;
//  nak_replay  a nak that arrives while a replay is running (CRC formats);
//  ack_lost    flits that carried an ack are corrupted;
//  buf_full    slow acks: the buffer fills to RETRY_DEPTH and the source is held;
//  timer       every ack lost: the replay timer expires after REPLAY_TIMEOUT cycles;
//  escalate    every flit corrupted both ways: escalate_o after replay_max replays, then a
//              retrain modelled as a clean channel and replay_all_i;
// With +reject=1 (the destination run) the protected formats run clean, then reject: single
// DATA flits, made unacceptable by the channel with a good CRC (destination not enabled,
// reserved destination, reserved slot type), must be rejected, not acknowledged, and
// replayed.
// With +seq_faults=1 (the sequence fault run) the protected formats run clean, then seq_faults:
// segments of random traffic in which the channels also remove, repeat and swap flits (in the
// 68-byte format too, where the sequence number is implicit), with CRC faults; every direction
// must have seen each kind of fault on DATA flits, and the scoreboards prove no loss,
// duplication or reordering.
// Raw runs clean and random without faults (Raw has no CRC). Sequence numbers wrap many times.
class tb_retry_test;
  localparam int unsigned DRAIN_CYCLES = 20000;
  localparam int unsigned RT_DEFAULT = 400;

  tb_retry_env              env;
  dnb_dv_pkg::dnb_dv_report rpt;
  string                    name;
  int unsigned              n_scenarios;
  bit                       seq_mode;
  bit                       reject_mode;

  function new(tb_retry_env e, string n);
    int unsigned v;
    env = e;
    rpt = e.rpt;
    name = n;
    n_scenarios = 0;
    if (!$value$plusargs("seq_faults=%d", v)) v = 0;
    seq_mode = (v != 0);
    if (!$value$plusargs("reject=%d", v)) v = 0;
    reject_mode = (v != 0);
    for (int s = 0; s < 2; s++) env.ch[s].seq_faults = seq_mode;
  endfunction

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge env.vif[0].clk);
  endtask

  // Controls of side s (nonblocking, as the units sample them).
  function void set_ctrl(int s, int unsigned rt, int unsigned rmax, int unsigned ath,
                         int unsigned ato);
    env.vif[s].replay_timeout <= 16'(rt);
    env.vif[s].replay_max <= 4'(rmax);
    env.vif[s].ack_threshold <= 8'(ath);
    env.vif[s].ack_timeout <= 16'(ato);
  endfunction

  function void default_ctrl();
    for (int s = 0; s < 2; s++) set_ctrl(s, RT_DEFAULT, 8, 8, 32);
  endfunction

  function void clean_channels();
    for (int s = 0; s < 2; s++) begin
      env.ch[s].clean();
      env.ch[s].ready_pct = 100;
      env.ch[s].jitter = 0;
      env.ch[s].base_lat = 6;
    end
  endfunction

  task automatic drain(string what);
    int unsigned n;
    for (int s = 0; s < 2; s++) env.src[s].stop();
    clean_channels();
    n = 0;
    while (!env.drained() && n < DRAIN_CYCLES) begin
      cycles(1);
      n++;
    end
    rpt.check(env.drained(), $sformatf(
              "%s: %s not drained after %0d cycles", name, what, DRAIN_CYCLES));
    cycles(20);
    n_scenarios++;
    rpt.info($sformatf("%s: %s done at cycle %0d", name, what, env.cyc));
  endtask

  task automatic do_reset();
    for (int s = 0; s < 2; s++) begin
      env.vif[s].rst_n <= 1'b0;
      env.vif[s].link_reset <= 1'b1;
      env.vif[s].replay_all <= 1'b0;
      env.vif[s].fmt <= env.fmt;
      env.vif[s].cred <= '0;
    end
    default_ctrl();
    cycles(5);
    for (int s = 0; s < 2; s++) env.vif[s].rst_n <= 1'b1;
    cycles(3);
    for (int s = 0; s < 2; s++) env.vif[s].link_reset <= 1'b0;
    cycles(2);
  endtask

  task automatic sc_clean();
    for (int s = 0; s < 2; s++) env.src[s].start(100, 10, 0);
    cycles(1500);
    drain("clean");
  endtask

  task automatic sc_random(int unsigned segments, bit faults);
    for (int unsigned g = 0; g < segments; g++) begin
      for (int s = 0; s < 2; s++) begin
        env.src[s].start(g == 0 ? 100 : $urandom_range(4, 1) * 25, $urandom_range(2, 0) * 30, 0);
        env.ch[s].ready_pct = ($urandom_range(2, 0) == 0) ? 100 : $urandom_range(95, 40);
        env.ch[s].jitter = $urandom_range(2, 0) * 4;
        env.ch[s].base_lat = $urandom_range(10, 2);
        if (faults) begin
          env.ch[s].drop_pm = $urandom_range(2, 0) * 10;
          env.ch[s].corrupt_pm = $urandom_range(2, 0) * 10;
          env.ch[s].remove_pm = $urandom_range(1, 0) * 5;
        end
      end
      cycles(1500);
    end
    drain(faults ? "random" : "random without faults");
  endtask

  // Side 0 sends a long run of flits that side 1 acknowledges slowly; flit 5 is corrupted, side
  // 1 naks, and a flit of the replay is corrupted so that the second nak reaches side 0 while it
  // is still replaying.
  task automatic sc_nak_replay();
    int unsigned n0;
    int unsigned r0;
    int unsigned len;
    int unsigned n;
    bit          small_buf;
    small_buf = env.depth <= 16;
    len = small_buf ? env.depth - 2 : 40;
    set_ctrl(1, 3000, 8, 200, 1000);
    set_ctrl(0, 3000, 8, 8, 32);
    for (int k = 0; k < 3; k++) begin
      n0 = env.mon[0].n_nak_in_replay;
      r0 = env.mon[0].n_replay_ctrl;
      env.ch[0].base_lat = 1;
      env.ch[1].base_lat = small_buf ? 12 : 1;
      env.ch[0].ready_pct = 100;
      env.ch[0].corrupt_data_at = small_buf ? 3 : 5;
      env.ch[0].corrupt_replay_at = small_buf ? 1 : 3;
      env.src[0].start(100, 0, len);
      // Small buffers: the whole run is sent before the first nak returns (long return
      // channel), then the replay is slowed by backpressure, so that the second nak (for the
      // first replayed flit) returns while the replay is still running.
      n = 0;
      while (env.mon[0].n_replay_ctrl == r0 && n < 1000) begin
        cycles(1);
        n++;
      end
      if (small_buf) env.ch[0].ready_pct = 20;
      cycles(1200 - n);
      rpt.check(env.mon[0].n_nak_in_replay > n0, $sformatf(
                "%s: nak_replay: no nak arrived during a replay", name));
      drain("nak_replay");
    end
    default_ctrl();
    cycles(2);
  endtask

  // Both sides send; the next flits side 1 sends that carry an ack are corrupted.
  task automatic sc_ack_lost();
    int unsigned n0;
    n0 = env.ch[1].n_faulty_ack;
    for (int s = 0; s < 2; s++) env.src[s].start(50, 20, 0);
    for (int k = 0; k < 10; k++) begin
      env.ch[1].corrupt_next_ack = 2;
      cycles(150);
    end
    rpt.check(env.ch[1].n_faulty_ack > n0, $sformatf("%s: ack_lost: no ack carrier corrupted", name
              ));
    drain("ack_lost");
  endtask

  // Side 1 acknowledges only after ACK_TIMEOUT cycles with a threshold above RETRY_DEPTH: side
  // 0 fills its buffer and must hold the source's DATA flits until the ack arrives, while the
  // CTRL flits it offers meanwhile pass.
  task automatic sc_buf_full();
    int unsigned stall0;
    int unsigned ctrl0;
    set_ctrl(1, 8000, 8, 255, 1500);
    set_ctrl(0, 8000, 8, 8, 32);
    stall0 = env.mon[0].n_full_stall;
    ctrl0 = env.mon[0].n_ctrl_full_taken;
    env.src[0].ctrl_when_full = 1'b1;
    env.src[0].start(100, 0, 3 * env.depth + 5);
    cycles(5000);
    env.src[0].ctrl_when_full = 1'b0;
    rpt.check(env.mon[0].n_ctrl_full_taken > ctrl0, $sformatf(
              "%s: buf_full: no CTRL flit taken while the buffer was full", name));
    rpt.check(env.mon[0].max_unacked == env.depth, $sformatf(
              "%s: buf_full: at most %0d unacknowledged flits, RETRY_DEPTH %0d",
              name,
              env.mon[0].max_unacked,
              env.depth
              ));
    rpt.check(
        env.mon[0].n_full_stall > stall0 + 20, $sformatf(
        "%s: buf_full: source held for only %0d cycles", name, env.mon[0].n_full_stall - stall0));
    drain("buf_full");
    default_ctrl();
    cycles(2);
  endtask

  // Every flit side 1 sends is corrupted: side 0's replay timer must fire REPLAY_TIMEOUT cycles
  // after its flits became outstanding, and again REPLAY_TIMEOUT cycles after each replay.
  task automatic sc_timer();
    int unsigned rt;
    int unsigned q0;
    int          t0;
    int          d;
    rt = 300;
    set_ctrl(0, rt, 15, 8, 32);
    set_ctrl(1, rt, 15, 8, 32);
    cycles(2);
    env.ch[1].corrupt_all = 1'b1;
    q0 = env.mon[0].replay_cycles.size();
    env.src[0].start(100, 0, 20);
    cycles(3 * rt + 100);
    rpt.check(env.mon[0].replay_cycles.size() >= q0 + 2, $sformatf(
              "%s: timer: %0d replays in %0d cycles with every ack lost",
              name,
              env.mon[0].replay_cycles.size() - q0,
              3 * rt + 100
              ));
    if (env.mon[0].replay_cycles.size() >= q0 + 2) begin
      t0 = env.mon[0].busy_start;
      d  = env.mon[0].replay_cycles[q0] - t0;
      rpt.check(
          d >= int'(rt) - 2 && d <= int'(rt) + 24, $sformatf(
          "%s: timer: first replay %0d cycles after the first flit, REPLAY_TIMEOUT %0d", name, d, rt
          ));
      d = env.mon[0].replay_cycles[q0+1] - env.mon[0].replay_cycles[q0];
      rpt.check(d >= int'(rt) - 2 && d <= int'(rt) + 24 + int'(env.depth), $sformatf(
                "%s: timer: replays %0d cycles apart, REPLAY_TIMEOUT %0d", name, d, rt));
    end
    rpt.check(env.mon[0].n_escalate == 0, $sformatf("%s: timer: escalated below replay_max", name));
    drain("timer");
    default_ctrl();
    cycles(2);
  endtask

  // Every flit corrupted in both directions: each side must escalate after replay_max replays
  // without progress; the retrain is modelled by a clean channel and replay_all_i. A clean
  // exchange first gives both sides ack progress, so that no replay count carries over.
  task automatic sc_escalate();
    int unsigned rt;
    int unsigned rmax;
    int unsigned e0   [2];
    int unsigned n;
    for (int s = 0; s < 2; s++) env.src[s].start(100, 0, 4);
    cycles(100);
    drain("escalate warm-up");
    rt   = 200;
    rmax = 3;
    for (int s = 0; s < 2; s++) begin
      set_ctrl(s, rt, rmax, 8, 32);
      e0[s] = env.mon[s].n_escalate;
    end
    cycles(2);
    for (int s = 0; s < 2; s++) begin
      env.ch[s].corrupt_all = 1'b1;
      env.src[s].start(100, 0, 10);
    end
    n = 0;
    while ((env.mon[0].n_escalate == e0[0] || env.mon[1].n_escalate == e0[1]) &&
           n < (rmax + 3) * (rt + 100)) begin
      cycles(1);
      n++;
    end
    for (int s = 0; s < 2; s++) begin
      rpt.check(env.mon[s].n_escalate > e0[s], $sformatf(
                "%s: escalate: side %0d did not escalate within %0d cycles", name, s, n));
    end
    for (int s = 0; s < 2; s++) env.src[s].stop();
    clean_channels();
    cycles(30);
    for (int s = 0; s < 2; s++) env.vif[s].replay_all <= 1'b1;
    cycles(1);
    for (int s = 0; s < 2; s++) env.vif[s].replay_all <= 1'b0;
    drain("escalate");
    default_ctrl();
    cycles(2);
  endtask

  // Random traffic while both channels remove, repeat and swap flits, besides CRC faults.
  task automatic sc_seq_faults(int unsigned segments);
    int unsigned r0[2];
    int unsigned p0[2];
    int unsigned w0[2];
    for (int s = 0; s < 2; s++) begin
      r0[s] = env.ch[s].n_removed_data;
      p0[s] = env.ch[s].n_repeated_data;
      w0[s] = env.ch[s].n_swapped_data;
    end
    for (int unsigned g = 0; g < segments; g++) begin
      for (int s = 0; s < 2; s++) begin
        env.src[s].start(g == 0 ? 100 : $urandom_range(4, 1) * 25, $urandom_range(2, 0) * 30, 0);
        env.ch[s].ready_pct = ($urandom_range(2, 0) == 0) ? 100 : $urandom_range(95, 40);
        env.ch[s].jitter = $urandom_range(2, 0) * 4;
        env.ch[s].base_lat = $urandom_range(10, 2);
        env.ch[s].remove_pm = $urandom_range(3, 1) * 4;
        env.ch[s].repeat_pm = $urandom_range(3, 1) * 4;
        env.ch[s].swap_pm = $urandom_range(3, 1) * 4;
        env.ch[s].drop_pm = $urandom_range(1, 0) * 5;
        env.ch[s].corrupt_pm = $urandom_range(1, 0) * 5;
      end
      cycles(1500);
    end
    for (int s = 0; s < 2; s++) begin
      rpt.check(
          env.ch[s].n_removed_data > r0[s] && env.ch[s].n_repeated_data > p0[s] &&
                    env.ch[s].n_swapped_data > w0[s],
          $sformatf(
          "%s: seq_faults: channel %0d removed %0d, repeated %0d, swapped %0d DATA flits",
          name,
          s,
          env.ch[s].n_removed_data - r0[s],
          env.ch[s].n_repeated_data - p0[s],
          env.ch[s].n_swapped_data - w0[s]
          ));
    end
    drain("seq_faults");
  endtask

  // Random traffic in both directions while the channels make single DATA flits unacceptable
  // (destination not enabled, reserved destination, reserved slot type) with a good CRC: each
  // must be rejected before it is acknowledged, naked and replayed, so nothing is lost.
  task automatic sc_reject(int unsigned n);
    int unsigned i0[2];
    for (int s = 0; s < 2; s++) i0[s] = env.ch[s].n_reject_inj;
    for (int s = 0; s < 2; s++) env.src[s].start(70, 20, 0);
    for (int unsigned k = 0; k < n; k++) begin
      env.ch[k%2].reject_next = 1;
      cycles(200);
    end
    drain("reject");
    for (int s = 0; s < 2; s++) begin
      rpt.check(
          env.ch[s].n_reject_inj >= i0[s] + n / 2 - 1 &&
                    env.ch[s].n_reject_var[env.ch[s].reject_vars-1] > 0,
          $sformatf(
          "%s: reject: channel %0d made %0d flits unacceptable (last variant: %0d)",
          name,
          s,
          env.ch[s].n_reject_inj - i0[s],
          env.ch[s].n_reject_var[env.ch[s].reject_vars-1]
          ));
      rpt.check(env.unp[1-s].n_reject == env.ch[s].n_reject_inj, $sformatf(
                "%s: reject: rx%0d saw %0d of the %0d unacceptable flits",
                name,
                1 - s,
                env.unp[1-s].n_reject,
                env.ch[s].n_reject_inj
                ));
    end
  endtask

  task automatic run();
    do_reset();
    sc_clean();
    if (reject_mode) begin
      if (env.fmt != dnb_pkg::FMT_RAW) sc_reject(32);
      return;
    end
    if (seq_mode) begin
      if (env.fmt == dnb_pkg::FMT_RAW) sc_random(2, 1'b0);
      else sc_seq_faults(10);
      return;
    end
    if (env.fmt == dnb_pkg::FMT_RAW) begin
      sc_random(6, 1'b0);
    end else begin
      sc_random(8, 1'b1);
      sc_nak_replay();
      sc_ack_lost();
      sc_buf_full();
      sc_timer();
      sc_escalate();
      sc_random(2, 1'b1);
    end
  endtask

  // Checks over the whole run, then the counts.
  function void final_check();
    for (int s = 0; s < 2; s++) begin
      env.mon[s].final_check();
      env.sb[s].final_check();
      rpt.check(env.mon[s].n_lat_strict > 0, $sformatf(
                "%s: tx%0d latency never measured clean", name, s));
      // CRC errors counted: each is a corrupted flit or the first DATA flit out of sequence
      // after a removed, repeated or swapped one (the CRC of a DATA flit is checked against
      // the receiver's count, formats section, sequence number in the CRC); a DATA flit that
      // arrives in the error state is dropped unchecked and not counted (retry engine,
      // receive). So at most one per fault, and at least one when there was a fault.
      rpt.check(env.unp[1-s].n_crc_err <= env.ch[s].n_faulty + env.ch[s].n_seq_faults(), $sformatf(
                "%s: rx%0d crc_err_o pulsed %0d times for %0d corrupted and %0d %s",
                name,
                1 - s,
                env.unp[1-s].n_crc_err,
                env.ch[s].n_faulty,
                env.ch[s].n_seq_faults(),
                "removed, repeated or swapped flits"
                ));
      if (env.ch[s].n_faulty != 0) begin
        rpt.check(env.unp[1-s].n_crc_err > 0, $sformatf(
                  "%s: rx%0d crc_err_o never pulsed for %0d corrupted flits",
                  name,
                  1 - s,
                  env.ch[s].n_faulty
                  ));
      end
      if (env.ch[s].n_faulty + env.ch[s].n_seq_faults() == 0) begin
        rpt.check(env.unp[1-s].n_crc_err == 0, $sformatf(
                  "%s: rx%0d crc_err_o pulsed %0d times on a clean channel",
                  name,
                  1 - s,
                  env.unp[1-s].n_crc_err
                  ));
      end
      // A 256-byte flit's seq field is checked only once its CRC has passed, which with the
      // sequence term needs the expected number: a correct transmitter never causes ERR_SEQ
      // (errors section).
      rpt.check(env.unp[1-s].n_seq_err == 0, $sformatf(
                "%s: rx%0d seq_err_o pulsed %0d times", name, 1 - s, env.unp[1-s].n_seq_err));
      if (env.fmt != dnb_pkg::FMT_RAW) begin
        rpt.check(env.mon[s].next_new > 0 || env.mon[s].n_new > 256, $sformatf(
                  "%s: tx%0d sequence numbers did not run", name, s));
        rpt.check(env.mon[s].n_new > 256, $sformatf(
                  "%s: tx%0d sequence numbers never wrapped", name, s));
      end
    end
    for (int s = 0; s < 2; s++) begin
      rpt.info($sformatf(
               "tx%0d: sent=%0d new=%0d replayed=%0d replays=%0d escalations=%0d",
               s,
               env.mon[s].n_out,
               env.mon[s].n_new,
               env.mon[s].n_replayed,
               env.mon[s].n_replay_ctrl,
               env.mon[s].n_escalate
               ));
      rpt.info($sformatf(
               "tx%0d: acks=%0d naks=%0d stale=%0d naks-in-replay=%0d inserted-ctrl=%0d",
               s,
               env.mon[s].n_acks,
               env.mon[s].n_naks,
               env.mon[s].n_stale,
               env.mon[s].n_nak_in_replay,
               env.mon[s].n_inserted_ctrl
               ));
      rpt.info($sformatf(
               "tx%0d: max-unacked=%0d full-stall=%0d latency=%0d..%0d clean=%0d",
               s,
               env.mon[s].max_unacked,
               env.mon[s].n_full_stall,
               env.mon[s].lat_min,
               env.mon[s].lat_max,
               env.mon[s].n_lat_strict
               ));
      rpt.info($sformatf(
               "ch%0d: flits=%0d faulty=%0d (data %0d ctrl %0d ack-carrying %0d)",
               s,
               env.ch[s].n_in,
               env.ch[s].n_faulty,
               env.ch[s].n_faulty_data,
               env.ch[s].n_faulty_ctrl,
               env.ch[s].n_faulty_ack
               ));
      rpt.info($sformatf(
               "ch%0d: repeated=%0d (data %0d) swapped=%0d (data pairs %0d)",
               s,
               env.ch[s].n_repeated,
               env.ch[s].n_repeated_data,
               env.ch[s].n_swapped,
               env.ch[s].n_swapped_data
               ));
      rpt.info($sformatf(
               "ch%0d: removed=%0d; rx%0d: delivered=%0d dropped-good-data=%0d",
               s,
               env.ch[s].n_removed,
               1 - s,
               env.unp[1-s].n_deliver_data,
               env.unp[1-s].n_drop_good_data
               ));
      rpt.info($sformatf(
               "rx%0d: crc_err=%0d seq_err=%0d flit_rx=%0d stale-credit-counts=%0d",
               1 - s,
               env.unp[1-s].n_crc_err,
               env.unp[1-s].n_seq_err,
               env.unp[1-s].n_flit_rx,
               env.unp[1-s].n_stale_cred
               ));
    end
    rpt.info($sformatf("scenarios=%0d cycles=%0d", n_scenarios, env.cyc));
    rpt.summary();
  endfunction
endclass
