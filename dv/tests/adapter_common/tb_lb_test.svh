// Scenarios of the adapter loopback test on one environment (tb_lb_env), in order:
//  bring-up    reset, the two dies' RDI reach ACTIVE at different times, the link state
//              managers exchange parameters over the sideband; both must raise link_up with the
//              best format both offer (exp_fmt);
//  pools       (dies with different CREDIT_SLOTS) in turn each die sends at full rate while
//              its partner frees nothing, until it has run out of the partner's pool;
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
// Phases of the fault runs, each chosen by a plusarg (they run after bring-up and a short
// random phase, instead of the phases above):
//  +hdr_sweep=N     (CRC formats) N passes over every bit of the first granule of a flit
//                   position (the header and, at 68 bytes, the rest of the PDS granule): in
//                   turn each bit is inverted in the first header that starts in a chunk, in
//                   both directions under traffic; passes in turn: only a header at chunk byte
//                   0 under heavy traffic, any first header under light traffic, and (where
//                   flits do not fill chunks exactly) only PDS granules;
//  +long_retrain=1  (CRC formats) retrains longer than three replay timeouts, begun while
//                   both dies hold unacknowledged flits: exactly one replay per die (the
//                   retrain's own), none counted in LS_RETRAIN, no escalation, no second
//                   retrain (adapter section, retry engine: retry state frozen outside ACTIVE);
//  +raw_retrain=1   (Raw) retrains under traffic: both dies take link_up down as they enter
//                   LS_RETRAIN and bring it up again through a new parameter exchange (adapter
//                   section, retrain in Raw format); every slot is delivered once or ended by
//                   the receiver's link_up fall, never delivered after it;
//  +cred_full=1     die 1's traffic fills die 0's pools, then die 0 sends to die 1, which
//                   acknowledges late, so die 0's retry buffer is full while die 0 frees its
//                   pools: each count change of die 0 must reach die 1 within CREDIT_TIMEOUT
//                   and the transit of a few flits, not after an ack (adapter section, retry
//                   engine: a CTRL flit is never stalled by a full buffer);
//  +pm_retrain=1    (CRC formats) a PHY retrain aborts a PM entry (L1) of die 0, first while it
//                   drains (packer stopped, flits unacknowledged), then while it waits for the
//                   partner's answer (its LM_PM_REQ reaches die 1 in LS_RETRAIN and is
//                   dropped): no further PM message, no L1 request, traffic resumes, nothing
//                   lost (adapter section, link state manager: a retrain aborts a PM entry);
//  +param_fault=N   instead of a bring-up, a parameter exchange that must fail (adapter section,
//                   link state manager, parameter mismatch): N = 1, die 1's PHY reports a lower
//                   trained rate than die 0's; N = 2, die 0's LM_PARAM_REQ reaches die 1 with
//                   a receive pool of 8 slots (below 4 x BEAT_SLOTS + 16). link_up must never
//                   rise; the die that sees the fault logs ERR_PARAM_MISMATCH (with a rate
//                   fault both do), both reach LS_LINKERROR and request an RDI reset;
//  +cred_loss=1     while die 1 frees its last slots, every CTRL flit with credits from die 1
//                   is corrupted (dropped by the CRC), then in a second round every CTRL flit
//                   from die 1 is erased (replaced by a good IDLE flit, as if lost): the
//                   counts must still reach die 0 afterwards (formats section, credits: a
//                   dropped or corrupted flit loses no credit).
// Every phase runs with the scoreboards and credit checks of the environment.
class tb_lb_test;
  localparam int unsigned DRAIN_CYCLES = 20000;

  tb_lb_env                       env;
  dnb_dv_pkg::dnb_dv_report       rpt;
  string                          name;
  dnb_pkg::fmt_e                  exp_fmt;
  logic                     [2:0] mask          [2];
  logic                     [2:0] supported;
  bit                             measure;
  bit                             corrupt;
  bit                             retrain;
  int unsigned                    chan_delay;
  int unsigned                    depth;
  int unsigned                    raw_bytes;
  int unsigned                    n_phases;
  // Fault runs.
  int unsigned                    hdr_sweep;
  bit                             long_retrain;
  bit                             raw_retrain;
  bit                             cred_full;
  bit                             cred_loss;
  bit                             pm_retrain;
  int unsigned                    param_fault;
  int unsigned                    n_link_up_exp;

  function new(tb_lb_env e, string n, logic [2:0] sup, logic [2:0] m0, logic [2:0] m1, bit meas,
               bit corr, bit retr, int unsigned cd, int unsigned dp, int unsigned rb);
    int unsigned v;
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
    depth = dp;
    raw_bytes = rb;
    n_phases = 0;
    exp_fmt = best_fmt((sup & m0) & (sup & m1));
    if (!$value$plusargs("hdr_sweep=%d", hdr_sweep)) hdr_sweep = 0;
    if (!$value$plusargs("long_retrain=%d", v)) v = 0;
    long_retrain = (v != 0);
    if (!$value$plusargs("raw_retrain=%d", v)) v = 0;
    raw_retrain = (v != 0);
    if (!$value$plusargs("cred_full=%d", v)) v = 0;
    cred_full = (v != 0);
    if (!$value$plusargs("cred_loss=%d", v)) v = 0;
    cred_loss = (v != 0);
    if (!$value$plusargs("param_fault=%d", param_fault)) param_fault = 0;
    if (!$value$plusargs("pm_retrain=%d", v)) v = 0;
    pm_retrain = (v != 0);
    n_link_up_exp = 1;
  endfunction

  function bit fault_run();
    return hdr_sweep != 0 || long_retrain || raw_retrain || cred_full || cred_loss || pm_retrain;
  endfunction

  // Flit bytes of the negotiated format (Raw: the configuration's layout).
  function int unsigned fmt_flit_bytes();
    if (exp_fmt == dnb_pkg::FMT_256) return 256;
    if (exp_fmt == dnb_pkg::FMT_68) return 68;
    return raw_bytes;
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
      env.sbl[d].expect_params(supported & mask[d], exp_fmt, env.ltsm.rate, env.pool[d]);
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
    // A framing model already following this format (from reset) keeps its place.
    for (int d = 0; d < 2; d++) begin
      if (env.ch[d].flit_bytes != fmt_flit_bytes()) env.ch[d].set_flit_bytes(fmt_flit_bytes());
    end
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

  // Cycles the link needs to carry one flit at the trained rate.
  function int unsigned flit_cycles();
    int unsigned cb;
    cb = env.ch[0].chunk_bits / 8;
    return env.ch[0].period * ((fmt_flit_bytes() + cb - 1) / cb);
  endfunction

  // Every bit of the first granule of a flit position, in turn, in the first header that starts
  // in a chunk, both directions at once, under traffic.
  task automatic ph_hdr_sweep(int unsigned passes);
    int unsigned nbits;
    int unsigned gap;
    int unsigned n;
    int unsigned f0   [2];
    int unsigned e0   [2];
    int unsigned ptype;
    nbits = 8 * env.ch[0].hdr_bytes();
    if (nbits < 32) nbits = 32;
    gap = 100 + 20 * flit_cycles();
    for (int d = 0; d < 2; d++) begin
      f0[d] = env.ch[d].n_hdr_flips;
      e0[d] = cnt(1 - d, dnb_pkg::CNT_CRC_ERR);
    end
    for (int unsigned p = 0; p < passes; p++) begin
      ptype = p % 3;
      if (ptype == 2 && 8 * fmt_flit_bytes() == env.ch[0].chunk_bits) ptype = 0;
      for (int unsigned b = 0; b < nbits; b++) begin
        for (int d = 0; d < 2; d++) begin
          // Light traffic: more CTRL flits and PDS among the first headers.
          if (ptype == 0) begin
            set_traffic(d, 25 * $urandom_range(4, 1), 25 * $urandom_range(4, 1),
                        25 * $urandom_range(4, 1), 25 * $urandom_range(3, 0));
          end else if (ptype == 1) begin
            set_traffic(d, 5 * $urandom_range(3, 0), 5 * $urandom_range(3, 0), 5 * $urandom_range(
                        3, 1), 50);
          end else begin
            // Sparse items: a flit then a pause, so that chunks end with a PDS.
            set_traffic(d, 1, 1, 1, 100);
          end
          env.rcv[d].free_pct = 100;
          env.ch[d].hdr_flip_bit = b;
          env.ch[d].hdr_flip_at0 = (ptype == 0);
          env.ch[d].hdr_flip_pds = (ptype == 2);
          env.ch[d].hdr_flip_arm = 1'b1;
        end
        n = 0;
        while ((env.ch[0].hdr_flip_arm || env.ch[1].hdr_flip_arm) && n < 4000) begin
          cycles(1);
          n++;
        end
        rpt.check(!env.ch[0].hdr_flip_arm && !env.ch[1].hdr_flip_arm, $sformatf(
                  "%s: hdr_sweep: bit %0d (pass %0d) not flipped within %0d cycles", name, b, p, n
                  ));
        cycles(gap);
      end
    end
    for (int d = 0; d < 2; d++) env.ch[d].hdr_flip_arm = 1'b0;
    drain("hdr_sweep");
    for (int d = 0; d < 2; d++) begin
      for (int unsigned b = 0; b < nbits; b++) begin
        rpt.check(env.ch[d].n_hdr_flip_bit[b] >= passes, $sformatf(
                  "%s: hdr_sweep: bit %0d flipped %0d times towards die %0d, %0d passes",
                  name,
                  b,
                  env.ch[d].n_hdr_flip_bit[b],
                  1 - d,
                  passes
                  ));
      end
      rpt.check(
          env.ch[d].n_hdr_flip_kind[dnb_pkg::FK_DATA] > 0 &&
                    env.ch[d].n_hdr_flip_kind[dnb_pkg::FK_CTRL] > 0,
          $sformatf("%s: hdr_sweep: no DATA or no CTRL header flipped towards die %0d", name, 1 - d
          ));
      if (passes >= 3 && 8 * fmt_flit_bytes() != env.ch[0].chunk_bits) begin
        rpt.check(env.ch[d].n_hdr_flip_kind[dnb_pkg::FK_PDS] >= nbits, $sformatf(
                  "%s: hdr_sweep: only %0d PDS flipped towards die %0d",
                  name,
                  env.ch[d].n_hdr_flip_kind[dnb_pkg::FK_PDS],
                  1 - d
                  ));
      end
      rpt.check(cnt(1 - d, dnb_pkg::CNT_CRC_ERR) > e0[d], $sformatf(
                "%s: hdr_sweep: no CRC or framing error counted by die %0d", name, 1 - d));
      rpt.info($sformatf(
               "%s: flit headers seen towards die %0d: IDLE %0d DATA %0d CTRL %0d PDS %0d",
               name,
               1 - d,
               env.ch[d].n_flits_seen[0],
               env.ch[d].n_flits_seen[1],
               env.ch[d].n_flits_seen[2],
               env.ch[d].n_flits_seen[3]
               ));
      rpt.info($sformatf(
               "%s: hdr_sweep towards die %0d: %0d flips (IDLE %0d DATA %0d CTRL %0d PDS %0d), %s",
               name,
               1 - d,
               env.ch[d].n_hdr_flips - f0[d],
               env.ch[d].n_hdr_flip_kind[0],
               env.ch[d].n_hdr_flip_kind[1],
               env.ch[d].n_hdr_flip_kind[2],
               env.ch[d].n_hdr_flip_kind[3],
               $sformatf(
                   "%0d CRC errors counted", cnt(1 - d, dnb_pkg::CNT_CRC_ERR) - e0[d]
               )
               ));
    end
  endtask

  // Retrains longer than three replay timeouts, begun with unacknowledged flits on both dies:
  // k = 0 asked through CTRL.RETRAIN_REQ of die 0, k = 1 started by die 1's PHY.
  task automatic ph_long_retrain();
    int unsigned        rt;
    int unsigned        rmax;
    int unsigned        n;
    int unsigned        len;
    int unsigned        r0   [2];
    int unsigned        e0   [2];
    int unsigned        c0   [2];
    int unsigned        q0   [2];
    int unsigned        t0;
    dnb_pkg::dnb_ctrl_t c;
    rt   = 150;
    rmax = 3;
    for (int d = 0; d < 2; d++) begin
      c = ctrl_value(d);
      c.replay_timeout = 16'(rt);
      c.replay_max = 4'(rmax);
      env.vif[d].ctrl <= c;
    end
    env.ltsm.retrain_cycles = 4 * rt + 40;
    for (int k = 0; k < 2; k++) begin
      for (int d = 0; d < 2; d++) set_traffic(d, 60, 60, 60, 20);
      cycles(300);
      n = 0;
      while (!(env.vif[0].adp_retry_used != 0 && env.vif[1].adp_retry_used != 0) && n < 2000) begin
        cycles(1);
        n++;
      end
      rpt.check(env.vif[0].adp_retry_used != 0 && env.vif[1].adp_retry_used != 0, $sformatf(
                "%s: long_retrain %0d: no cycle with unacknowledged flits on both dies", name, k));
      t0 = env.ltsm.n_retrain;
      for (int d = 0; d < 2; d++) begin
        r0[d] = cnt(d, dnb_pkg::CNT_REPLAY);
        c0[d] = cnt(d, dnb_pkg::CNT_RETRAIN);
        e0[d] = env.n_err[d][dnb_pkg::ERR_REPLAY_ESC];
        q0[d] = env.n_replay_in_retrain[d];
      end
      rpt.info($sformatf(
               "%s: long_retrain %0d with %0d/%0d unacknowledged flits",
               name,
               k,
               env.vif[0].adp_retry_used,
               env.vif[1].adp_retry_used
               ));
      if (k == 0) begin
        c = env.vif[0].ctrl;
        c.retrain_req = 1'b1;
        env.vif[0].ctrl <= c;
        cycles(1);
        c.retrain_req = 1'b0;
        env.vif[0].ctrl <= c;
      end else begin
        env.ltsm.retrain(1);
      end
      // The retrain runs from the RDI retrain until both link state managers are back in
      // LS_ACTIVE.
      n = 0;
      while (env.ltsm.n_retrain == t0 && n < 200) begin
        cycles(1);
        n++;
      end
      len = 0;
      while (env.vif[0].lsm_state == dnb_pkg::LS_ACTIVE && len < 50) begin
        cycles(1);
        len++;
      end
      while (!(env.vif[0].lsm_state == dnb_pkg::LS_ACTIVE &&
               env.vif[1].lsm_state == dnb_pkg::LS_ACTIVE) && len < 20 * rt) begin
        cycles(1);
        len++;
      end
      rpt.check(
          len > 3 * rt, $sformatf(
          "%s: long_retrain %0d: the retrain lasted %0d cycles, not above 3 x %0d", name, k, len, rt
          ));
      cycles(400);
      drain($sformatf("long_retrain %0d", k));
      rpt.check(env.ltsm.n_retrain == t0 + 1, $sformatf(
                "%s: long_retrain %0d: %0d retrains, expected 1", name, k, env.ltsm.n_retrain - t0
                ));
      for (int d = 0; d < 2; d++) begin
        rpt.check(cnt(d, dnb_pkg::CNT_REPLAY) == r0[d] + 1, $sformatf(
                  "%s: long_retrain %0d: die %0d replayed %0d times, expected exactly 1",
                  name,
                  k,
                  d,
                  cnt(
                      d, dnb_pkg::CNT_REPLAY
                  ) - r0[d]
                  ));
        rpt.check(env.n_replay_in_retrain[d] == q0[d], $sformatf(
                  "%s: long_retrain %0d: die %0d counted %0d replays in LS_RETRAIN",
                  name,
                  k,
                  d,
                  env.n_replay_in_retrain[d] - q0[d]
                  ));
        rpt.check(env.n_err[d][dnb_pkg::ERR_REPLAY_ESC] == e0[d], $sformatf(
                  "%s: long_retrain %0d: die %0d escalated %0d times",
                  name,
                  k,
                  d,
                  env.n_err[d][dnb_pkg::ERR_REPLAY_ESC] - e0[d]
                  ));
        rpt.check(cnt(d, dnb_pkg::CNT_RETRAIN) == c0[d] + 1, $sformatf(
                  "%s: long_retrain %0d: die %0d counted %0d retrains, expected 1",
                  name,
                  k,
                  d,
                  cnt(
                      d, dnb_pkg::CNT_RETRAIN
                  ) - c0[d]
                  ));
      end
    end
    env.ltsm.retrain_cycles = 80;
    for (int d = 0; d < 2; d++) env.vif[d].ctrl <= ctrl_value(d);
    cycles(2);
  endtask

  // Retrains in Raw format under traffic: k = 0 asked through CTRL.RETRAIN_REQ of die 0, k = 1
  // started by die 1's PHY. Both dies must take link_up down and bring it up again.
  task automatic ph_raw_retrain();
    int unsigned        n;
    int unsigned        t0;
    int unsigned        dn0  [2];
    int unsigned        up0  [2];
    int unsigned        lost0[2];
    int unsigned        fl0  [2];
    int unsigned        lost;
    dnb_pkg::dnb_ctrl_t c;
    env.allow_drop = 1'b1;
    lost = 0;
    for (int k = 0; k < 2; k++) begin
      for (int d = 0; d < 2; d++) set_traffic(d, 60, 60, 60, 20);
      cycles(300);
      t0 = env.ltsm.n_retrain;
      for (int d = 0; d < 2; d++) begin
        dn0[d]   = env.n_link_down[d];
        up0[d]   = env.n_link_up[d];
        lost0[d] = env.sb[d].n_link_lost;
        fl0[d]   = env.ch[d].n_flushed;
      end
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
      while (!(env.n_link_up[0] > up0[0] && env.n_link_up[1] > up0[1]) && n < 10000) begin
        cycles(1);
        n++;
      end
      rpt.check(env.ltsm.n_retrain == t0 + 1, $sformatf(
                "%s: raw_retrain %0d: %0d retrains, expected 1", name, k, env.ltsm.n_retrain - t0));
      for (int d = 0; d < 2; d++) begin
        rpt.check(env.n_link_down[d] == dn0[d] + 1 && env.n_link_up[d] == up0[d] + 1, $sformatf(
                  "%s: raw_retrain %0d: die %0d took link_up down %0d times and up %0d times",
                  name,
                  k,
                  d,
                  env.n_link_down[d] - dn0[d],
                  env.n_link_up[d] - up0[d]
                  ));
        lost += env.sb[d].n_link_lost - lost0[d] + env.ch[d].n_flushed - fl0[d];
      end
      n_link_up_exp++;
      cycles(300);
      drain($sformatf("raw_retrain %0d", k));
    end
    rpt.check(lost > 0, $sformatf(
              "%s: raw_retrain: no slot or chunk was in flight at any retrain", name));
    rpt.info($sformatf(
             "%s: raw_retrain: slots or chunks in flight at the retrains %0d, %s %0d/%0d",
             name,
             lost,
             "slots received with link_up low (dropped)",
             env.rcv[0].n_dropped_down,
             env.rcv[1].n_dropped_down
             ));
    env.allow_drop = 1'b0;
  endtask

  // Die 1's traffic first fills die 0's receive pools. Then die 0 sends to die 1, which
  // acknowledges only after ACK_TIMEOUT (its threshold is above RETRY_DEPTH; it sends no DATA
  // flit and, freeing nothing, no credit CTRL flit that would carry an ack), with die 0's
  // replay timer longer: die 0's retry buffer stays full for long stretches while die 0 frees
  // the slots of its pools, and each freed count must reach die 1 without waiting for an ack.
  // Every CTRL flit carries the ack state, and the packer resends its unchanged counts in a
  // CTRL flit every 16 x CREDIT_TIMEOUT + 15 cycles (adapter section, packer: periodic
  // resend), so die 1's CREDIT_TIMEOUT is raised for the phase until that period is longer
  // than the phase; die 1 frees nothing, so its change timeout plays no part.
  task automatic ph_cred_full();
    dnb_pkg::dnb_ctrl_t c;
    int unsigned        ato;
    int unsigned        bound;
    int unsigned        n;
    ato = 1500;
    set_traffic(1, 100, 100, 100, 20);
    env.drv[0].enabled  = 1'b0;
    env.rcv[0].free_pct = 0;
    cycles(1500);
    env.drv[1].enabled = 1'b0;
    n = 0;
    while (!(env.sb[1].outstanding() == 0 && env.vif[0].adp_retry_used == 0 &&
             env.vif[1].adp_retry_used == 0) && n < 5000) begin
      cycles(1);
      n++;
    end
    c = ctrl_value(1);
    c.ack_threshold = 8'd255;
    c.ack_timeout = 16'(ato);
    c.credit_timeout = 16'(ato);
    env.vif[1].ctrl <= c;
    c = ctrl_value(0);
    c.replay_timeout = 16'(4 * ato);
    env.vif[0].ctrl <= c;
    env.rcv[1].free_pct = 0;
    cycles(2);
    set_traffic(0, 100, 100, 100, 20);
    env.rcv[0].free_pct = 5;
    env.rcv[0].free_max = 2;
    env.clat[0].clear();
    env.clat[0].full_level = depth;
    env.clat[0].armed = 1'b1;
    cycles(3 * ato);
    env.clat[0].armed = 1'b0;
    // CREDIT_TIMEOUT, the packer, the retry transmitter, the gearboxes, the channel and the
    // unpacker, with a few flits ahead in the transmit path.
    bound = 16 + 8 * flit_cycles() + chan_delay + 32;
    rpt.check(env.clat[0].n_full_cycles > ato / 2, $sformatf(
              "%s: cred_full: die 0's retry buffer full in only %0d cycles",
              name,
              env.clat[0].n_full_cycles
              ));
    rpt.check(
        env.clat[0].n_full > 10, $sformatf(
        "%s: cred_full: only %0d credit changes timed with a full buffer", name, env.clat[0].n_full
        ));
    rpt.check(env.clat[0].max_full <= bound, $sformatf(
              "%s: cred_full: credit return took up to %0d cycles with a full buffer, bound %0d",
              name,
              env.clat[0].max_full,
              bound
              ));
    $display(
        "MEASURED adapter_loopback %s_credit_return_full_buffer_cycles %0d %s", name,
        env.clat[0].max_full,
        $sformatf(
            "(max over %0d changes in %0d full cycles; %0d over all %0d; %s %0d, ack timeout %0d)",
            env.clat[0].n_full, env.clat[0].n_full_cycles, env.clat[0].max_delay,
            env.clat[0].n_timed, "bench bound", bound, ato));
    env.vif[0].ctrl <= ctrl_value(0);
    env.vif[1].ctrl <= ctrl_value(1);
    drain("cred_full");
  endtask

  // Dies with different pools: in turn each die sends at full rate while its partner frees
  // nothing, until the die has run out of the credits of its partner's pool in every class
  // (formats section, credits: its counters start from the pool the partner advertised). The
  // final check wants both dies to have run out and the larger pool to have held more than
  // the smaller one; random traffic alone need not reach either with pools that cover the
  // credit round trip.
  task automatic ph_pools();
    int unsigned n;
    bit          out;
    for (int d = 0; d < 2; d++) begin
      set_traffic(d, 100, 100, 100, 20);
      env.drv[1-d].enabled = 1'b0;
      env.rcv[1-d].free_pct = 0;
      n = 0;
      out = 1'b0;
      while (!out && n < 5000) begin
        cycles(1);
        n++;
        out = 1'b1;
        for (int c = 0; c < 3; c++) begin
          if (env.drv[d].credits[c] >= int'(env.drv[d].item_slots(1'b0))) out = 1'b0;
        end
      end
      rpt.check(out, $sformatf(
                "%s: pools: die %0d still had credits %0d/%0d/%0d of the partner's pool of %0d",
                name,
                d,
                env.drv[d].credits[0],
                env.drv[d].credits[1],
                env.drv[d].credits[2],
                env.pool[1-d]
                ));
      cycles(100);
      drain($sformatf("pools %0d", d));
    end
  endtask

  // Die 0's traffic fills die 1's receive pools, which die 1 frees slowly; once everything is
  // delivered and acknowledged, every CTRL flit with credits from die 1 is dropped (CRC) while
  // die 1 frees the rest. The counts must still reach die 0.
  task automatic ph_cred_loss(bit erase);
    int unsigned n;
    int unsigned k0;
    bit          lost;
    set_traffic(0, 100, 100, 100, 20);
    env.drv[1].enabled  = 1'b0;
    env.rcv[1].free_pct = 3;
    env.rcv[1].free_max = 1;
    cycles(1500);
    env.drv[0].enabled = 1'b0;
    n = 0;
    while (!(env.sb[0].outstanding() == 0 && env.vif[0].adp_retry_used == 0 &&
             env.vif[1].adp_retry_used == 0) && n < 5000) begin
      cycles(1);
      n++;
    end
    k0 = env.ch[1].n_cred_killed + env.ch[1].n_cred_erased;
    env.ch[1].cred_kill = !erase;
    env.ch[1].cred_erase = erase;
    env.rcv[1].free_pct = 100;
    env.rcv[1].free_max = 16;
    n = 0;
    while (!env.rcv[1].empty() && n < 5000) begin
      cycles(1);
      n++;
    end
    cycles(200);
    env.ch[1].cred_kill = 1'b0;
    env.ch[1].cred_erase = 1'b0;
    lost = !env.drv[0].credits_full();
    rpt.check(env.ch[1].n_cred_killed + env.ch[1].n_cred_erased > k0 && lost, $sformatf(
              "%s: cred_loss: %0d credit CTRL flits %s, die 0's credits %0d/%0d/%0d",
              name,
              env.ch[1].n_cred_killed + env.ch[1].n_cred_erased - k0,
              erase ? "erased" : "corrupted",
              env.drv[0].credits[0],
              env.drv[0].credits[1],
              env.drv[0].credits[2]
              ));
    rpt.info($sformatf(
             "%s: cred_loss: %0d credit CTRL flits %s; credits of die 0 %0d/%0d/%0d",
             name,
             env.ch[1].n_cred_killed + env.ch[1].n_cred_erased - k0,
             erase ? "erased" : "corrupted",
             env.drv[0].credits[0],
             env.drv[0].credits[1],
             env.drv[0].credits[2]
             ));
    drain(erase ? "cred_loss erased" : "cred_loss corrupted");
  endtask

  // A PHY retrain during die 0's PM entry: k = 0 while it drains, k = 1 while it waits for the
  // answer to its LM_PM_REQ.
  task automatic ph_pm_retrain();
    dnb_pkg::dnb_ctrl_t c;
    int unsigned        n;
    int unsigned        req0;
    int unsigned        ack0;
    int unsigned        acc0;
    bit                 reached;
    for (int d = 0; d < 2; d++) env.sbl[d].pm_ok = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (k == 0) for (int d = 0; d < 2; d++) set_traffic(d, 80, 80, 80, 20);
      else for (int d = 0; d < 2; d++) set_traffic(d, 10, 10, 10, 50);
      cycles(300);
      req0 = env.sbl[0].n_op[dnb_pkg::LM_PM_REQ];
      c = ctrl_value(0);
      c.pm_req = 2'd1;
      env.vif[0].ctrl <= c;
      cycles(1);
      env.vif[0].ctrl <= ctrl_value(0);
      n = 0;
      reached = 1'b0;
      while (!reached && n < 1000) begin
        cycles(1);
        n++;
        if (k == 0) begin
          // Drain step: the packer takes no item and flits are still unacknowledged.
          reached = env.vif[0].tx_ready == '0 && env.vif[0].adp_retry_used != 0 &&
              env.sbl[0].n_op[dnb_pkg::LM_PM_REQ] == req0;
        end else begin
          reached = env.sbl[0].n_op[dnb_pkg::LM_PM_REQ] != req0;
        end
      end
      rpt.check(reached, $sformatf(
                "%s: pm_retrain %0d: die 0 never %s",
                name,
                k,
                k == 0 ? "drained with flits unacknowledged" : "sent LM_PM_REQ"
                ));
      req0 = env.sbl[0].n_op[dnb_pkg::LM_PM_REQ];
      ack0 = env.sbl[1].n_op[dnb_pkg::LM_PM_ACK];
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
      acc0 = env.drv[0].n_accepted[0] + env.drv[0].n_accepted[1] + env.drv[0].n_accepted[2];
      for (int d = 0; d < 2; d++) set_traffic(d, 50, 50, 50, 20);
      cycles(600);
      rpt.check(
          env.drv[0].n_accepted[0] + env.drv[0].n_accepted[1] + env.drv[0].n_accepted[2] > acc0,
          $sformatf("%s: pm_retrain %0d: die 0 took no FDI item after the retrain", name, k));
      drain($sformatf("pm_retrain %0d", k));
      rpt.check(
          env.sbl[0].n_op[dnb_pkg::LM_PM_REQ] == req0 &&
                    env.sbl[1].n_op[dnb_pkg::LM_PM_ACK] == ack0,
          $sformatf(
          "%s: pm_retrain %0d: after the retrain die 0 sent %0d LM_PM_REQ, die 1 %0d %s",
          name,
          k,
          env.sbl[0].n_op[dnb_pkg::LM_PM_REQ] - req0,
          env.sbl[1].n_op[dnb_pkg::LM_PM_ACK] - ack0,
          "LM_PM_ACK"
          ));
      for (int d = 0; d < 2; d++) begin
        rpt.check(env.vif[d].lsm_state == dnb_pkg::LS_ACTIVE, $sformatf(
                  "%s: pm_retrain %0d: die %0d in %s", name, k, d, env.vif[d].lsm_state.name()));
      end
    end
  endtask

  task automatic run_faults();
    bit crc;
    crc = (exp_fmt != dnb_pkg::FMT_RAW);
    // Every class of both dies carries traffic at least here.
    for (int d = 0; d < 2; d++) set_traffic(d, 60, 60, 60, 30);
    cycles(500);
    drain("warm-up");
    if (hdr_sweep != 0) begin
      rpt.check(crc, $sformatf("%s: hdr_sweep asked for in Raw format", name));
      if (crc) ph_hdr_sweep(hdr_sweep);
    end
    if (long_retrain) begin
      rpt.check(crc, $sformatf("%s: long_retrain asked for in Raw format", name));
      if (crc) ph_long_retrain();
    end
    if (raw_retrain) begin
      rpt.check(!crc, $sformatf("%s: raw_retrain asked for in a CRC format", name));
      if (!crc) ph_raw_retrain();
    end
    if (pm_retrain) begin
      rpt.check(crc, $sformatf("%s: pm_retrain asked for in Raw format", name));
      if (crc) ph_pm_retrain();
    end
    if (cred_full) ph_cred_full();
    if (cred_loss) begin
      ph_cred_loss(1'b0);
      ph_cred_loss(1'b1);
    end
    ph_random(1, 0);
  endtask

  // A parameter exchange that must fail (param_fault 1: rate, 2: pool out of range).
  task automatic ph_param_mismatch();
    bit          seen_err[2];
    int unsigned m0      [2];
    env.ltsm.reset_ok = 1'b1;
    if (param_fault == 1) env.ltsm.rate1_off = 1;
    if (param_fault == 2) env.sbl[0].bad_pool = 8;
    for (int d = 0; d < 2; d++) begin
      env.vif[d].rst_n <= 1'b0;
      env.vif[d].ctrl  <= ctrl_value(d);
      env.sbl[d].linkerror_ok = 1'b1;
      env.sbl[d].expect_params(supported & mask[d], exp_fmt,
                               (d == 1) ? env.ltsm.rate - env.ltsm.rate1_off : env.ltsm.rate,
                               env.pool[d]);
      seen_err[d] = 1'b0;
    end
    cycles(10);
    for (int d = 0; d < 2; d++) env.vif[d].rst_n <= 1'b1;
    for (int unsigned n = 0; n < 4000; n++) begin
      cycles(1);
      for (int d = 0; d < 2; d++) begin
        if (env.vif[d].lsm_state == dnb_pkg::LS_LINKERROR) seen_err[d] = 1'b1;
      end
    end
    for (int d = 0; d < 2; d++) m0[d] = env.n_err[d][dnb_pkg::ERR_PARAM_MISMATCH];
    for (int d = 0; d < 2; d++) begin
      rpt.check(env.n_link_up[d] == 0, $sformatf(
                "%s: param_fault %0d: die %0d raised link_up %0d times",
                name,
                param_fault,
                d,
                env.n_link_up[d]
                ));
      rpt.check(seen_err[d] && env.ltsm.n_reset_req[d] > 0, $sformatf(
                "%s: param_fault %0d: die %0d LS_LINKERROR seen %0b, RDI reset requests %0d",
                name,
                param_fault,
                d,
                seen_err[d],
                env.ltsm.n_reset_req[d]
                ));
      if (param_fault == 1 || d == 1) begin
        rpt.check(m0[d] > 0, $sformatf(
                  "%s: param_fault %0d: die %0d logged no ERR_PARAM_MISMATCH", name, param_fault, d
                  ));
      end
      rpt.check(env.sbl[d].n_op[dnb_pkg::LM_PARAM_REQ] > 0, $sformatf(
                "%s: param_fault %0d: die %0d sent no LM_PARAM_REQ", name, param_fault, d));
    end
    rpt.info($sformatf(
             "%s: param_fault %0d: mismatches %0d/%0d, RDI resets %0d/%0d, LM_LINKERROR %0d/%0d",
             name,
             param_fault,
             m0[0],
             m0[1],
             env.ltsm.n_reset_req[0],
             env.ltsm.n_reset_req[1],
             env.sbl[0].n_op[dnb_pkg::LM_LINKERROR],
             env.sbl[1].n_op[dnb_pkg::LM_LINKERROR]
             ));
    n_phases++;
  endtask

  task automatic run();
    bit crc;
    if (param_fault != 0) begin
      ph_param_mismatch();
      return;
    end
    bring_up();
    if (fault_run()) begin
      run_faults();
      return;
    end
    crc = (exp_fmt != dnb_pkg::FMT_RAW);
    if (env.pool[0] != env.pool[1]) ph_pools();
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
    if (param_fault != 0) begin
      rpt.info($sformatf("%s: phases=%0d cycles=%0d", name, n_phases, env.cyc));
      rpt.summary();
      return;
    end
    for (int d = 0; d < 2; d++) begin
      env.sb[d].final_check();
      env.sbl[d].final_check();
      if (env.ltsm.train_cycles[d] + env.sbl[d].delay < env.ltsm.train_cycles[1-d]) begin
        rpt.check(env.sbl[d].n_early > 0, $sformatf(
                  "%s: no message of die %0d reached die %0d ahead of its state", name, d, 1 - d));
      end
      rpt.check(
          env.rcv[d].n_dropped_down == 0, $sformatf(
          "%s: die %0d received %0d slots with link_up low", name, d, env.rcv[d].n_dropped_down));
      // Dies with different pools: each transmit model must have run out of the partner's
      // credits at some point, so the partner's pool, not its own, bounded its traffic.
      // The die with the larger pool must have held more slots than the smaller pool (its
      // partner counted from the advertised pool, not from its own).
      if (env.pool[0] != env.pool[1]) begin
        rpt.check(env.drv[d].n_no_credit > 0, $sformatf(
                  "%s: die %0d never ran out of the credits of the partner's pool of %0d",
                  name,
                  d,
                  env.pool[1-d]
                  ));
      end
      if (env.pool[d] > env.pool[1-d]) begin
        rpt.check(
            env.rcv[d].max_occ[0] > env.pool[1-d] || env.rcv[d].max_occ[1] > env.pool[1-d]
                      || env.rcv[d].max_occ[2] > env.pool[1-d],
            $sformatf(
            "%s: die %0d (pool %0d) never held more than the partner's pool of %0d slots",
            name,
            d,
            env.pool[d],
            env.pool[1-d]
            ));
      end
      rpt.check(env.n_link_up[d] == n_link_up_exp, $sformatf(
                "%s: die %0d raised link_up %0d times, expected %0d",
                name,
                d,
                env.n_link_up[d],
                n_link_up_exp
                ));
      if (corrupt && !fault_run() && exp_fmt != dnb_pkg::FMT_RAW) begin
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
