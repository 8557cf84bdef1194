// Scenarios of the adapter loopback test on one environment (tb_lb_env), in order:
//  bring-up    reset, the two dies' RDI reach ACTIVE at different times, the link state
//              managers exchange parameters over the sideband; both must raise link_up with the
//              best format both offer (exp_fmt);
//  latency     (measure) single stream beats on an idle link: FDI handshake of the beat to its
//              last slot on the partner's rx_slot, against the performance section's budget;
//  throughput  (measure) every class of both dies offers an item every cycle: the RDI must carry
//              one flit per cycle with no bubble while traffic waits (adapter section, packer;
//              test plan: one 256-byte flit per cycle with no bubble);
//  random      segments of random offer rates, header/beat mixes and receive buffer release
//              rates (credits run out and return);
//  corrupt     (corrupt, CRC formats) random bit bursts on the RDI in both directions;
//  retrain     (retrain, CRC formats) a retrain requested through CTRL.RETRAIN_REQ and one
//              started by the PHY, each with traffic in flight: nothing lost, link_up high;
//  drain       sources stopped: every slot delivered, every buffer freed, every credit back.
// Every phase runs with the scoreboards and credit checks of the environment.
class tb_lb_test;
  localparam int unsigned DRAIN_CYCLES = 20000;

  tb_lb_env                       env;
  dnb_dv_pkg::dnb_dv_report       rpt;
  string                          name;
  dnb_pkg::fmt_e                  exp_fmt;
  logic                     [2:0] mask       [2];
  logic                     [2:0] supported;
  bit                             measure;
  bit                             corrupt;
  bit                             retrain;
  int unsigned                    chan_delay;
  int unsigned                    n_phases;

  function new(tb_lb_env e, string n, logic [2:0] sup, logic [2:0] m0, logic [2:0] m1, bit meas,
               bit corr, bit retr, int unsigned cd);
    env = e;
    rpt = e.rpt;
    name = n;
    supported = sup;
    mask[0] = m0;
    mask[1] = m1;
    measure = meas;
    corrupt = corr;
    retrain = retr;
    chan_delay = cd;
    n_phases = 0;
    exp_fmt = best_fmt((sup & m0) & (sup & m1));
  endfunction

  // Best common format (formats section: 256B, then 68B, then Raw).
  static function dnb_pkg::fmt_e best_fmt(logic [2:0] common);
    if (common[dnb_pkg::FMT_MASK_256]) return dnb_pkg::FMT_256;
    if (common[dnb_pkg::FMT_MASK_68]) return dnb_pkg::FMT_68;
    return dnb_pkg::FMT_RAW;
  endfunction

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge env.vif[0].clk);
  endtask

  function dnb_pkg::dnb_ctrl_t ctrl_value(int d);
    dnb_pkg::dnb_ctrl_t c;
    c = '0;
    c.link_en = 1'b1;
    c.rate_cap = 2'd3;
    c.fmt_mask = mask[d];
    c.idle_fill = 1'b0;
    c.arb_weight = 16'h1444;
    c.partial_flit_timeout = 8'd0;
    c.replay_timeout = 16'd400;
    c.replay_max = 4'd8;
    c.ack_threshold = 8'd8;
    c.ack_timeout = 16'd16;
    c.credit_timeout = 16'd16;
    c.train_timeout = 24'd20000;
    c.relock_time = 24'd64;
    c.pattern_words = 16'd64;
    return c;
  endfunction

  task automatic bring_up();
    int unsigned n;
    for (int d = 0; d < 2; d++) begin
      env.vif[d].rst_n <= 1'b0;
      env.vif[d].ctrl  <= ctrl_value(d);
      env.sbl[d].expect_params(supported & mask[d], exp_fmt, env.ltsm.rate, env.drv[d].pool);
    end
    cycles(10);
    for (int d = 0; d < 2; d++) env.vif[d].rst_n <= 1'b1;
    n = 0;
    while (!(env.vif[0].link_up === 1'b1 && env.vif[1].link_up === 1'b1) && n < 5000) begin
      cycles(1);
      n++;
    end
    rpt.check(env.vif[0].link_up === 1'b1 && env.vif[1].link_up === 1'b1, $sformatf(
              "%s: bring-up: link_up %b/%b after %0d cycles",
              name,
              env.vif[0].link_up,
              env.vif[1].link_up,
              n
              ));
    cycles(2);
    for (int d = 0; d < 2; d++) begin
      rpt.check(env.vif[d].adp_fmt == exp_fmt, $sformatf(
                "%s: die %0d format %s in ACTIVE, expected %s (masks %b/%b)",
                name,
                d,
                env.vif[d].adp_fmt.name(),
                exp_fmt.name(),
                mask[0],
                mask[1]
                ));
      rpt.check(env.vif[d].lsm_state == dnb_pkg::LS_ACTIVE, $sformatf(
                "%s: die %0d link state %s after link_up", name, d, env.vif[d].lsm_state.name()));
    end
    rpt.info($sformatf("%s: link up in %0d cycles, format %s", name, n, exp_fmt.name()));
    n_phases++;
  endtask

  function void set_traffic(int d, int unsigned pct0, int unsigned pct1, int unsigned pct2,
                            int unsigned hdr);
    env.drv[d].enabled = 1'b1;
    env.drv[d].offer_pct[0] = pct0;
    env.drv[d].offer_pct[1] = pct1;
    env.drv[d].offer_pct[2] = pct2;
    for (int c = 0; c < 3; c++) env.drv[d].hdr_pct[c] = hdr;
  endfunction

  task automatic drain(string what);
    int unsigned n;
    for (int d = 0; d < 2; d++) begin
      env.drv[d].enabled   = 1'b0;
      env.rcv[d].free_pct  = 100;
      env.ch[d].corrupt_pm = 0;
    end
    n = 0;
    while (!env.drained() && n < DRAIN_CYCLES) begin
      cycles(1);
      n++;
    end
    rpt.check(env.drained(), {
              $sformatf(
                  "%s: %s not drained after %0d cycles: outstanding slots %0d/%0d, ",
                  name,
                  what,
                  n,
                  env.sb[0].outstanding(),
                  env.sb[1].outstanding()
              ),
              $sformatf(
                  "credits %0d %0d %0d / %0d %0d %0d, retry used %0d/%0d",
                  env.drv[0].credits[0],
                  env.drv[0].credits[1],
                  env.drv[0].credits[2],
                  env.drv[1].credits[0],
                  env.drv[1].credits[1],
                  env.drv[1].credits[2],
                  env.vif[0].adp_retry_used,
                  env.vif[1].adp_retry_used
              )
              });
    cycles(10);
    n_phases++;
    rpt.info($sformatf("%s: %s drained in %0d cycles (cycle %0d)", name, what, n, env.cyc));
  endtask

  // Single stream beats (header item, then the beat) on an idle link.
  task automatic ph_latency();
    int unsigned lat_target;
    for (int d = 0; d < 2; d++) env.sb[d].lat_reset();
    for (int k = 0; k < 20; k++) begin
      for (int d = 0; d < 2; d++) begin
        set_traffic(d, 0, 0, 100, 100);
      end
      cycles(1);
      for (int d = 0; d < 2; d++) env.drv[d].hdr_pct[2] = 0;
      cycles(1);
      for (int d = 0; d < 2; d++) env.drv[d].enabled = 1'b0;
      cycles(60);
    end
    drain("latency");
    // Performance section, latency budget: the adapter's registers are cycles 1 to 3 (transmit)
    // and 13 to 14 (receive); the channel model stands for cycles 4 to 12.
    lat_target = 3 + chan_delay + 2;
    for (int d = 0; d < 2; d++) begin
      rpt.check(env.sb[d].lat_n >= 10, $sformatf(
                "%s: latency: only %0d beats measured", name, env.sb[d].lat_n));
      rpt.check(env.sb[d].lat_max <= lat_target, $sformatf(
                "%s: latency: FDI to FDI %0d..%0d cycles with a %0d-cycle RDI channel, budget %0d",
                name,
                env.sb[d].lat_min,
                env.sb[d].lat_max,
                chan_delay,
                lat_target
                ));
    end
    $display(
        "MEASURED adapter_loopback %s_fdi_to_fdi_latency_cycles %0d %s", name, env.sb[0].lat_max,
        $sformatf("(min %0d; RDI channel %0d cycles for the PHY and 6-cycle channel; target 14)",
                  env.sb[0].lat_min, chan_delay));
  endtask

  // Every class of both dies offers an item every cycle, beats mostly.
  task automatic ph_throughput();
    int unsigned warm;
    int unsigned win;
    int unsigned c0;
    int unsigned f0;
    int unsigned s0;
    int unsigned v0;
    int unsigned chunks;
    int unsigned flits;
    int unsigned slots;
    int unsigned waiting;
    real         fpc;
    warm = 200;
    win  = 4000;
    for (int d = 0; d < 2; d++) begin
      set_traffic(d, 100, 100, 100, 3);
      env.rcv[d].free_pct = 100;
      env.rcv[d].free_max = 16;
    end
    cycles(warm);
    c0 = env.ch[0].n_chunks;
    f0 = env.ch[0].n_data_flits;
    s0 = env.ch[0].n_data_slots;
    v0 = env.drv[0].n_any_valid;
    cycles(win);
    chunks = env.ch[0].n_chunks - c0;
    flits = env.ch[0].n_data_flits - f0;
    slots = env.ch[0].n_data_slots - s0;
    waiting = env.drv[0].n_any_valid - v0;
    fpc = real'(chunks) / real'(win);
    rpt.check(waiting == win, $sformatf(
              "%s: throughput: traffic waited in only %0d of %0d cycles (credits or the model)",
              name,
              waiting,
              win
              ));
    rpt.check(chunks == win, $sformatf(
              "%s: throughput: %0d flits in %0d cycles with traffic waiting (%0d bubbles)",
              name,
              chunks,
              win,
              win - chunks
              ));
    rpt.check(flits == chunks, $sformatf(
              "%s: throughput: %0d of %0d flits were not DATA flits", name, chunks - flits, chunks
              ));
    $display("MEASURED adapter_loopback %s_flits_per_cycle %0.3f %s", name, fpc,
             "(target 1.000: one flit per cycle, no bubble, while traffic waits)");
    $display("MEASURED adapter_loopback %s_bubbles %0d (in %0d cycles with traffic waiting; %s)",
             name, win - chunks, win, "target 0");
    $display("MEASURED adapter_loopback %s_slots_per_data_flit %0.2f (of 15)", name,
             flits == 0 ? 0.0 : real'(slots) / real'(flits));
    drain("throughput");
  endtask

  task automatic ph_random(int unsigned segments, int unsigned corrupt_pm_max);
    for (int unsigned g = 0; g < segments; g++) begin
      for (int d = 0; d < 2; d++) begin
        set_traffic(d, 25 * $urandom_range(4, 0), 25 * $urandom_range(4, 0), 25 * $urandom_range(
                    4, 0), 25 * $urandom_range(4, 0));
        env.rcv[d].free_pct  = ($urandom_range(3, 0) == 0) ? $urandom_range(10, 2) : 100;
        env.rcv[d].free_max  = $urandom_range(16, 1);
        env.ch[d].corrupt_pm = (corrupt_pm_max == 0) ? 0 : $urandom_range(corrupt_pm_max, 1);
      end
      cycles(1500);
    end
    drain(corrupt_pm_max == 0 ? "random" : "corrupt");
  endtask

  // Traffic in flight while both dies retrain: one retrain asked through CTRL.RETRAIN_REQ of
  // die 0, one started by die 1's PHY.
  task automatic ph_retrain();
    int unsigned r0;
    int unsigned n;
    dnb_pkg::dnb_ctrl_t c;
    for (int k = 0; k < 2; k++) begin
      for (int d = 0; d < 2; d++) set_traffic(d, 60, 60, 60, 20);
      cycles(300);
      r0 = env.ltsm.n_retrain;
      if (k == 0) begin
        c = ctrl_value(0);
        c.retrain_req = 1'b1;
        env.vif[0].ctrl <= c;
        cycles(1);
        env.vif[0].ctrl <= ctrl_value(0);
      end else begin
        env.ltsm.retrain(1);
      end
      n = 0;
      while (env.ltsm.n_retrain == r0 && n < 200) begin
        cycles(1);
        n++;
      end
      rpt.check(
          env.ltsm.n_retrain > r0, $sformatf(
          "%s: retrain %0d: no RDI_REQ_RETRAIN within %0d cycles of CTRL.RETRAIN_REQ", name, k, n));
      cycles(600);
      drain($sformatf("retrain %0d", k));
      for (int d = 0; d < 2; d++) begin
        rpt.check(
            env.vif[d].lsm_state == dnb_pkg::LS_ACTIVE, $sformatf(
            "%s: die %0d link state %s after the retrain", name, d, env.vif[d].lsm_state.name()));
      end
    end
  endtask

  task automatic run();
    bit crc;
    bring_up();
    crc = (exp_fmt != dnb_pkg::FMT_RAW);
    if (measure) begin
      ph_latency();
      ph_throughput();
    end
    ph_random(6, 0);
    if (corrupt && crc) ph_random(6, 8);
    if (retrain && crc) ph_retrain();
    ph_random(2, 0);
  endtask

  // Pulses counted of an adapter event counter of die d.
  function int unsigned cnt(int d, dnb_pkg::cnt_e c);
    return env.n_cnt[d][int'(c)];
  endfunction

  function void final_check();
    for (int d = 0; d < 2; d++) begin
      env.sb[d].final_check();
      env.sbl[d].final_check();
      if (env.ltsm.train_cycles[d] + env.sbl[d].delay < env.ltsm.train_cycles[1-d]) begin
        rpt.check(env.sbl[d].n_early > 0, $sformatf(
                  "%s: no message of die %0d reached die %0d ahead of its state", name, d, 1 - d));
      end
      rpt.check(env.n_link_up[d] == 1, $sformatf(
                "%s: die %0d raised link_up %0d times", name, d, env.n_link_up[d]));
      if (corrupt && exp_fmt != dnb_pkg::FMT_RAW) begin
        rpt.check(env.ch[d].n_corrupted > 0 && cnt(1 - d, dnb_pkg::CNT_CRC_ERR) > 0, $sformatf(
                  "%s: %0d chunks corrupted towards die %0d, %0d CRC errors counted",
                  name,
                  env.ch[d].n_corrupted,
                  1 - d,
                  cnt(
                      1 - d, dnb_pkg::CNT_CRC_ERR
                  )
                  ));
      end
      if (exp_fmt == dnb_pkg::FMT_RAW) begin
        rpt.check(cnt(d, dnb_pkg::CNT_REPLAY) == 0 && cnt(d, dnb_pkg::CNT_CRC_ERR) == 0, $sformatf(
                  "%s: die %0d counted replays or CRC errors in Raw format", name, d));
      end
      rpt.info($sformatf(
               "die %0d: items sent %0d/%0d/%0d, slots received %0d/%0d/%0d",
               d,
               env.drv[d].n_accepted[0],
               env.drv[d].n_accepted[1],
               env.drv[d].n_accepted[2],
               env.rcv[d].n_slots[0],
               env.rcv[d].n_slots[1],
               env.rcv[d].n_slots[2]
               ));
      rpt.info($sformatf(
               "die %0d: max buffer %0d/%0d/%0d, min credits %0d/%0d/%0d",
               d,
               env.rcv[d].max_occ[0],
               env.rcv[d].max_occ[1],
               env.rcv[d].max_occ[2],
               env.drv[d].min_credits[0],
               env.drv[d].min_credits[1],
               env.drv[d].min_credits[2]
               ));
      rpt.info($sformatf(
               "die %0d: chunks sent %0d, corrupted %0d, flushed %0d",
               d,
               env.ch[d].n_chunks,
               env.ch[d].n_corrupted,
               env.ch[d].n_flushed
               ));
      rpt.info($sformatf(
               "die %0d: sideband messages sent %0d, %0d of them ahead of the partner",
               d,
               env.sbl[d].n_msgs,
               env.sbl[d].n_early
               ));
      rpt.info($sformatf(
               "die %0d: flit_tx %0d flit_rx %0d crc_err %0d seq_err %0d replay %0d %s",
               d,
               cnt(
                   d, dnb_pkg::CNT_FLIT_TX
               ),
               cnt(
                   d, dnb_pkg::CNT_FLIT_RX
               ),
               cnt(
                   d, dnb_pkg::CNT_CRC_ERR
               ),
               cnt(
                   d, dnb_pkg::CNT_SEQ_ERR
               ),
               cnt(
                   d, dnb_pkg::CNT_REPLAY
               ),
               $sformatf(
                   "retrain %0d", cnt(d, dnb_pkg::CNT_RETRAIN)
               )
               ));
    end
    rpt.info($sformatf(
             "%s: phases=%0d cycles=%0d retrains=%0d", name, n_phases, env.cyc, env.ltsm.n_retrain
             ));
    rpt.summary();
  endfunction
endclass
