// Environment of the mixed-pair tests: die A (CFG_A) and die B (CFG_B) of dnb_phy + dnb_ltsm +
// dnb_sb_ctrl, whose configurations differ in lane word width (MAX_RATE) or module count,
// back to back through the front-end device models (dnb_fe_pair with CFG_B; the channels
// join or cut lane words and connect the modules both dies have). Holds the device model
// configurations (ch[0] A to B, ch[1] B to A, pll[d], sbl[d]), the control fields of each die
// (pif.ctrl[d], register reset values with the test-length timers), a byte-stream scoreboard
// and an RDI driver per direction, and a monitor per die (tb_phy_die_monitor: sideband order,
// responses in their own state, PLL relock). The test calls start(), the tasks below, then
// finish().
class tb_phy_mixed_env #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_A = dnb_cfg_pkg::DNB_CFG_RFCTL,
    parameter dnb_cfg_pkg::dnb_cfg_t CFG_B = dnb_cfg_pkg::DNB_CFG_RFCTL
);
  localparam int unsigned NE = dnb_pkg::NUM_ERR;

  string                              name;
  virtual tb_pair_if                  pif;
  virtual dnb_rdi_if #(.CFG(CFG_A))   rdi_a;
  virtual dnb_rdi_if #(.CFG(CFG_B))   rdi_b;
  virtual dnb_csr_if #(.CFG(CFG_A))   csr_a;
  virtual dnb_csr_if #(.CFG(CFG_B))   csr_b;
  dnb_dv_pkg::dnb_dv_report           rpt;
  dnb_fe_pkg::dnb_fe_lane_cfg         ch         [ 2];
  dnb_fe_pkg::dnb_fe_pll_cfg          pll        [ 2];
  dnb_fe_pkg::dnb_fe_sb_cfg           sbl        [ 2];
  tb_mixed_scoreboard #(CFG_A, CFG_B) sb_ab;
  tb_mixed_scoreboard #(CFG_B, CFG_A) sb_ba;
  tb_mixed_driver #(CFG_A, CFG_B)     drv_a;
  tb_mixed_driver #(CFG_B, CFG_A)     drv_b;
  tb_phy_die_monitor #(CFG_A)         mon_a;
  tb_phy_die_monitor #(CFG_B)         mon_b;
  bit                                 err_allowed[NE];

  function new(string n, virtual tb_pair_if p, virtual dnb_rdi_if #(.CFG(CFG_A)) ra,
               virtual dnb_rdi_if #(.CFG(CFG_B)) rb, virtual dnb_csr_if #(.CFG(CFG_A)) ca,
               virtual dnb_csr_if #(.CFG(CFG_B)) cb, virtual dnb_fe_if #(.CFG(CFG_A)) fa,
               virtual dnb_fe_if #(.CFG(CFG_B)) fb, virtual dnb_sb_msg_if rx_a,
               virtual dnb_sb_msg_if tx_a, virtual dnb_sb_msg_if rx_b, virtual dnb_sb_msg_if tx_b);
    name  = n;
    pif   = p;
    rdi_a = ra;
    rdi_b = rb;
    csr_a = ca;
    csr_b = cb;
    rpt   = new(n);
    for (int d = 0; d < 2; d++) begin
      ch[d]  = new();
      pll[d] = new();
      sbl[d] = new();
    end
    pif.ctrl[0] = default_ctrl(CFG_A.MAX_RATE);
    pif.ctrl[1] = default_ctrl(CFG_B.MAX_RATE);
    sb_ab = new({n, ".a2b"}, rb, p);
    sb_ba = new({n, ".b2a"}, ra, p);
    drv_a = new(ra, p, sb_ab);
    drv_b = new(rb, p, sb_ba);
    mon_a = new({n, ".mon_a"}, 0, p, ca, fa, rx_a, tx_a);
    mon_b = new({n, ".mon_b"}, 1, p, cb, fb, rx_b, tx_b);
    foreach (err_allowed[e]) err_allowed[e] = 1'b0;
  endfunction

  // Register reset values (registers section) with the test-length timers of the link
  // training section: train_timeout 20,000, relock_time 64, pattern_words 64.
  static function dnb_pkg::dnb_ctrl_t default_ctrl(int unsigned max_rate);
    dnb_pkg::dnb_ctrl_t c = '0;
    c.link_en = 1'b1;
    c.rate_cap = 2'(max_rate);
    c.fmt_mask = 3'b111;
    c.arb_weight = 16'h0333;
    c.ack_threshold = 8;
    c.ack_timeout = 64;
    c.credit_timeout = 64;
    c.replay_timeout = 2048;
    c.replay_max = 4;
    c.train_timeout = 24'd20000;
    c.relock_time = 24'd64;
    c.resend_period = 16'd1024;
    c.pattern_words = 16'd64;
    c.pattern_err_max = 8'd0;
    c.sb_timeout = 16'd4096;
    return c;
  endfunction

  // Reset both dies (16 sideband cycles), then release.
  task start();
    pif.lrst_n  = 1'b0;
    pif.sbrst_n = 1'b0;
    fork
      sb_ab.run();
      sb_ba.run();
      drv_a.run();
      drv_b.run();
      mon_a.run();
      mon_b.run();
    join_none
    repeat (16) @(posedge pif.sbclk);
    @(negedge pif.lclk);
    pif.lrst_n  = 1'b1;
    pif.sbrst_n = 1'b1;
  endtask

  function bit both_active();
    return rdi_a.state_sts == dnb_pkg::RDI_ACTIVE && rdi_b.state_sts == dnb_pkg::RDI_ACTIVE;
  endfunction

  // Wait until both dies report RDI_ACTIVE; returns the cycles waited, fails after max_cycles.
  task wait_active(int unsigned max_cycles, output int unsigned cycles);
    cycles = 0;
    while (!both_active()) begin
      @(posedge pif.lclk);
      cycles++;
      if (cycles >= max_cycles) begin
        rpt.error($sformatf(
                  "not both ACTIVE after %0d cycles: A %s, B %s (A:%s | B:%s)",
                  cycles,
                  csr_a.ltsm_state.name(),
                  csr_b.ltsm_state.name(),
                  mon_a.trace_str(),
                  mon_b.trace_str()
                  ));
        return;
      end
    end
  endtask

  // Error code by its name in dnb_pkg (the specification's name), or -1.
  static function int err_code_by_name(string n);
    for (int e = 1; e < NE; e++) begin
      dnb_pkg::err_code_e c = dnb_pkg::err_code_e'(e);
      if (c.name() == n) return e;
    end
    return -1;
  endfunction

  // Check the trained rate and width on both dies (RDI, front end and status).
  function void check_trained(int unsigned rate, bit half);
    rpt.check(
        rdi_a.rate == 2'(rate) && csr_a.ltsm_rate == 2'(rate) && mon_a.fe.rate == 2'(rate),
        $sformatf(
        "die A rate %0d / %0d / %0d, expected %0d", rdi_a.rate, csr_a.ltsm_rate, mon_a.fe.rate, rate
        ));
    rpt.check(
        rdi_b.rate == 2'(rate) && csr_b.ltsm_rate == 2'(rate) && mon_b.fe.rate == 2'(rate),
        $sformatf(
        "die B rate %0d / %0d / %0d, expected %0d", rdi_b.rate, csr_b.ltsm_rate, mon_b.fe.rate, rate
        ));
    rpt.check(rdi_a.half_width == half && csr_a.ltsm_half_width == half, $sformatf(
              "die A half_width %0b, expected %0b", rdi_a.half_width, half));
    rpt.check(rdi_b.half_width == half && csr_b.ltsm_half_width == half, $sformatf(
              "die B half_width %0b, expected %0b", rdi_b.half_width, half));
    rpt.check(mon_a.visits(dnb_pkg::LT_TRAINERROR) == 0 && mon_b.visits(dnb_pkg::LT_TRAINERROR
              ) == 0, "a die went to TRAINERROR");
  endfunction

  // Send random chunks both ways until each driver has had n accepted and the bytes sent each
  // way fill whole received chunks, then wait for the scoreboards to drain.
  task traffic(int unsigned n, int unsigned max_cycles = 200000);
    int unsigned start_a = drv_a.sent;
    int unsigned start_b = drv_b.sent;
    int unsigned c = 0;
    if (!both_active()) begin
      rpt.error($sformatf("no traffic of %0d chunks: the link is not ACTIVE", n));
      return;
    end
    drv_a.enable = 1'b1;
    drv_b.enable = 1'b1;
    while ((drv_a.enable || drv_b.enable) && c < max_cycles) begin
      @(posedge pif.lclk);
      c++;
      // Stop only between two offers (no chunk held for tx_ready, so none is taken in this
      // cycle and none follows), with whole received chunks sent.
      if (drv_a.sent - start_a >= n && !rdi_a.tx_valid && (drv_a.sent * drv_a.TB) % sb_ab.RB == 0)
        drv_a.enable = 1'b0;
      if (drv_b.sent - start_b >= n && !rdi_b.tx_valid && (drv_b.sent * drv_b.TB) % sb_ba.RB == 0)
        drv_b.enable = 1'b0;
    end
    drv_a.enable = 1'b0;
    drv_b.enable = 1'b0;
    rpt.check(c < max_cycles, $sformatf(
              "traffic of %0d chunks each way took over %0d cycles", n, max_cycles));
    c = 0;
    while ((rdi_a.tx_valid || rdi_b.tx_valid || sb_ab.pending() > 0 || sb_ba.pending() > 0)
           && c < 500) begin
      @(posedge pif.lclk);
      c++;
    end
    rpt.check(sb_ab.pending() == 0 && sb_ba.pending() == 0, $sformatf(
              "bytes not delivered: A to B %0d, B to A %0d", sb_ab.pending(), sb_ba.pending()));
    rpt.check(sb_ab.checked > 0 && sb_ba.checked > 0, "no chunk checked");
  endtask

  // CTRL.RETRAIN_REQ of die d, one cycle.
  task pulse_retrain(int d);
    @(negedge pif.lclk);
    pif.ctrl[d].retrain_req = 1'b1;
    @(negedge pif.lclk);
    pif.ctrl[d].retrain_req = 1'b0;
  endtask

  // End of test: unexpected error events and the summaries.
  function void finish();
    for (int e = 1; e < NE; e++) begin
      if (!err_allowed[e]) begin
        rpt.check(mon_a.err_count[e] == 0 && mon_b.err_count[e] == 0, $sformatf(
                  "unexpected error events %s: die A %0d, die B %0d",
                  dnb_pkg::err_code_e'(e),
                  mon_a.err_count[e],
                  mon_b.err_count[e]
                  ));
      end
    end
    rpt.info($sformatf("die A trace:%s", mon_a.trace_str()));
    rpt.info($sformatf("die B trace:%s", mon_b.trace_str()));
    rpt.info($sformatf(
             "chunks: A sent %0d, B checked %0d; B sent %0d, A checked %0d",
             drv_a.sent,
             sb_ab.checked,
             drv_b.sent,
             sb_ba.checked
             ));
    mon_a.rpt.summary();
    mon_b.rpt.summary();
    sb_ab.rpt.summary();
    sb_ba.rpt.summary();
    rpt.summary();
  endfunction
endclass
