// Environment of the PHY pair tests: two dies (A = 0, B = 1) of dnb_phy + dnb_ltsm +
// dnb_sb_ctrl back to back through the front-end device models (dnb_fe_pair). Holds the
// device model configurations (ch[0] A to B, ch[1] B to A, pll[d], sbl[0] A to B sideband,
// sbl[1] B to A), the control fields of each die (pif.ctrl[d]), an RDI driver per die feeding
// the scoreboard of its direction (sb[0] checks what A sent, at B), and a monitor per die.
// The test sets the configurations, calls start(), then the tasks below, then finish().
class tb_phy_pair_env #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned NE = dnb_pkg::NUM_ERR;

  string                               name;
  virtual tb_pair_if                   pif;
  virtual dnb_rdi_if #(.CFG(CFG))      rdi          [ 2];
  virtual dnb_csr_if #(.CFG(CFG))      csr          [ 2];
  virtual dnb_phy_ctrl_if #(.CFG(CFG)) pc           [ 2];
  dnb_dv_pkg::dnb_dv_report            rpt;
  dnb_fe_pkg::dnb_fe_lane_cfg          ch           [ 2];
  dnb_fe_pkg::dnb_fe_pll_cfg           pll          [ 2];
  dnb_fe_pkg::dnb_fe_sb_cfg            sbl          [ 2];
  tb_rdi_scoreboard #(CFG)             sb           [ 2];
  tb_rdi_driver #(CFG)                 drv          [ 2];
  tb_phy_die_monitor #(CFG)            mon          [ 2];
  // Error codes a test expects; any other error event fails finish().
  bit                                  err_allowed  [NE];
  int unsigned                         link_en_delay[ 2];

  function new(string n, virtual tb_pair_if p, virtual dnb_rdi_if #(.CFG(CFG)) rdi_a,
               virtual dnb_rdi_if #(.CFG(CFG)) rdi_b, virtual dnb_csr_if #(.CFG(CFG)) csr_a,
               virtual dnb_csr_if #(.CFG(CFG)) csr_b, virtual dnb_fe_if #(.CFG(CFG)) fe_a,
               virtual dnb_fe_if #(.CFG(CFG)) fe_b, virtual dnb_sb_msg_if rx_a,
               virtual dnb_sb_msg_if tx_a, virtual dnb_sb_msg_if rx_b, virtual dnb_sb_msg_if tx_b,
               virtual dnb_phy_ctrl_if #(.CFG(CFG)) pc_a,
               virtual dnb_phy_ctrl_if #(.CFG(CFG)) pc_b);
    name = n;
    pif = p;
    rdi[0] = rdi_a;
    rdi[1] = rdi_b;
    csr[0] = csr_a;
    csr[1] = csr_b;
    pc[0] = pc_a;
    pc[1] = pc_b;
    rpt = new(n);
    for (int d = 0; d < 2; d++) begin
      ch[d] = new();
      pll[d] = new();
      sbl[d] = new();
      link_en_delay[d] = 0;
      pif.ctrl[d] = default_ctrl();
    end
    // sb[0]: chunks A sent, checked on B's receive side.
    sb[0]  = new({n, ".a2b"}, rdi_b, p);
    sb[1]  = new({n, ".b2a"}, rdi_a, p);
    drv[0] = new(rdi_a, p, sb[0]);
    drv[1] = new(rdi_b, p, sb[1]);
    mon[0] = new({n, ".mon_a"}, 0, p, csr_a, fe_a, rx_a, tx_a);
    mon[1] = new({n, ".mon_b"}, 1, p, csr_b, fe_b, rx_b, tx_b);
    foreach (err_allowed[e]) err_allowed[e] = 1'b0;
  endfunction

  // Register reset values (registers section) with the test-length timers of the link
  // training section: train_timeout 20,000, relock_time 64, pattern_words 64.
  static function dnb_pkg::dnb_ctrl_t default_ctrl();
    dnb_pkg::dnb_ctrl_t c = '0;
    c.link_en = 1'b1;
    c.rate_cap = 2'(CFG.MAX_RATE);
    c.half_width_cap = 1'b0;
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

  // Reset both dies (16 sideband cycles), then release; LINK_EN of die d is held low for
  // link_en_delay[d] cycles after reset when the test set a delay.
  task start();
    bit en[2];
    for (int d = 0; d < 2; d++) begin
      en[d] = pif.ctrl[d].link_en;
      if (link_en_delay[d] > 0) pif.ctrl[d].link_en = 1'b0;
    end
    pif.lrst_n  = 1'b0;
    pif.sbrst_n = 1'b0;
    fork
      sb[0].run();
      sb[1].run();
      drv[0].run();
      drv[1].run();
      mon[0].run();
      mon[1].run();
    join_none
    debug_dump(500);
    repeat (16) @(posedge pif.sbclk);
    @(negedge pif.lclk);
    pif.lrst_n  = 1'b1;
    pif.sbrst_n = 1'b1;
    for (int d = 0; d < 2; d++) begin
      if (link_en_delay[d] > 0) begin
        automatic int dd = d;
        automatic bit e = en[d];
        fork
          begin
            repeat (link_en_delay[dd]) @(negedge pif.lclk);
            pif.ctrl[dd].link_en = e;
          end
        join_none
      end
    end
  endtask

  function bit both_active();
    return rdi[0].state_sts == dnb_pkg::RDI_ACTIVE && rdi[1].state_sts == dnb_pkg::RDI_ACTIVE;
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
                  csr[0].ltsm_state.name(),
                  csr[1].ltsm_state.name(),
                  mon[0].trace_str(),
                  mon[1].trace_str()
                  ));
        return;
      end
    end
  endtask

  // Check the trained rate and width on both dies (RDI, front end and status).
  function void check_trained(int unsigned rate, bit half);
    for (int d = 0; d < 2; d++) begin
      rpt.check(rdi[d].state_sts == dnb_pkg::RDI_ACTIVE, $sformatf(
                "die %0d state_sts %s", d, rdi[d].state_sts.name()));
      rpt.check(rdi[d].rate == 2'(rate), $sformatf(
                "die %0d RDI rate %0d, expected %0d", d, rdi[d].rate, rate));
      rpt.check(csr[d].ltsm_rate == 2'(rate), $sformatf(
                "die %0d status rate %0d, expected %0d", d, csr[d].ltsm_rate, rate));
      rpt.check(mon[d].fe.rate == 2'(rate), $sformatf(
                "die %0d fe.rate %0d, expected %0d", d, mon[d].fe.rate, rate));
      rpt.check(rdi[d].half_width == half, $sformatf(
                "die %0d RDI half_width %0b, expected %0b", d, rdi[d].half_width, half));
      rpt.check(csr[d].ltsm_half_width == half, $sformatf(
                "die %0d status half_width %0b, expected %0b", d, csr[d].ltsm_half_width, half));
    end
  endfunction

  // Check the failed-lane mask of the direction received by die d, module m. The registers
  // section does not say whether the status mask (LANE_FAIL) is the one the die's receiver
  // found or the one its transmitter applies, so the check passes when either the receiving
  // die d or its partner reports exp; the data check is what proves the mask is applied.
  function void check_lane_fail(int d, int m, logic [PL-1:0] exp);
    logic [PL-1:0] rx_mask = csr[d].ltsm_lane_fail[m];
    logic [PL-1:0] tx_mask = csr[1-d].ltsm_lane_fail[m];
    rpt.check(rx_mask == exp || tx_mask == exp, $sformatf(
              "to die %0d module %0d: lane fail %h (receiver), %h (transmitter), expected %h",
              d,
              m,
              rx_mask,
              tx_mask,
              exp
              ));
  endfunction

  // Send random chunks both ways until each driver has had n accepted, then wait for the
  // scoreboards to drain (the channel and PHY latency).
  task traffic(int unsigned n, int unsigned max_cycles = 200000);
    int unsigned start0 = drv[0].sent;
    int unsigned start1 = drv[1].sent;
    int unsigned c = 0;
    if (!both_active()) begin
      rpt.error($sformatf("no traffic of %0d chunks: the link is not ACTIVE", n));
      return;
    end
    drv[0].enable = 1'b1;
    drv[1].enable = 1'b1;
    while ((drv[0].sent - start0 < n || drv[1].sent - start1 < n) && c < max_cycles) begin
      @(posedge pif.lclk);
      c++;
      if (drv[0].sent - start0 >= n) drv[0].enable = 1'b0;
      if (drv[1].sent - start1 >= n) drv[1].enable = 1'b0;
    end
    drv[0].enable = 1'b0;
    drv[1].enable = 1'b0;
    rpt.check(c < max_cycles, $sformatf(
              "traffic of %0d chunks each way took over %0d cycles", n, max_cycles));
    drain();
  endtask

  // Wait until nothing is offered and both scoreboards are empty (at most 500 cycles).
  task drain();
    int unsigned c = 0;
    while ((rdi[0].tx_valid || rdi[1].tx_valid || sb[0].pending() > 0 || sb[1].pending() > 0)
           && c < 500) begin
      @(posedge pif.lclk);
      c++;
    end
    rpt.check(sb[0].pending() == 0 && sb[1].pending() == 0, $sformatf(
              "chunks not delivered: A to B %0d, B to A %0d", sb[0].pending(), sb[1].pending()));
  endtask

  // With +debug: print both dies' PHY control and results every `period` cycles.
  task debug_dump(int unsigned period);
    if (!$test$plusargs("debug")) return;
    fork
      forever begin
        repeat (period) @(posedge pif.lclk);
        for (int d = 0; d < 2; d++) begin
          rpt.info($sformatf(
                   {
                     "die %0d %s tx_mode %s tx_pat %s rx_pat %s cmp_words %0d ",
                     "err_mask %h vld_ok %b rev %b rev_err %h dsk %b/%b rev_q %b ",
                     "fail %h half %b rate %0d"
                   },
                   d,
                   csr[d].ltsm_state.name(),
                   pc[d].tx_mode.name(),
                   pc[d].tx_pat.name(),
                   pc[d].rx_pat.name(),
                   pc[d].cmp_words,
                   pc[d].cmp_err_mask,
                   pc[d].vld_ok,
                   pc[d].rev_detect,
                   pc[d].rev_err_mask,
                   pc[d].deskew_done,
                   pc[d].deskew_fail,
                   pc[d].reverse,
                   pc[d].fail_mask,
                   pc[d].half_width,
                   pc[d].rate
                   ));
        end
      end
    join_none
  endtask

  // Wait for the link to leave ACTIVE (at most leave_max cycles), then for both dies in ACTIVE
  // again (at most return_max more); cycles counts from the call to both dies in ACTIVE.
  task wait_return(int unsigned leave_max, int unsigned return_max, output int unsigned cycles);
    int unsigned more;
    cycles = 0;
    while (both_active() && cycles < leave_max) begin
      @(posedge pif.lclk);
      cycles++;
    end
    rpt.check(!both_active(), $sformatf("the link did not leave ACTIVE in %0d cycles", leave_max));
    wait_active(return_max, more);
    cycles += more;
  endtask

  // Request a retrain on die d (CTRL.RETRAIN_REQ) and return the cycles from the request to
  // both dies in ACTIVE again.
  task retrain(int d, int unsigned return_max, output int unsigned cycles);
    pulse_retrain(d);
    wait_return(1000, return_max, cycles);
    cycles += 2;
  endtask

  // Number of error events of code e on die d so far.
  function int unsigned errors(int d, dnb_pkg::err_code_e e);
    return mon[d].err_count[e];
  endfunction

  // Error code by its name in dnb_pkg (the specification's name), or -1 if the package has no
  // such code; lets a test name a code the design may not have yet without a build error.
  static function int err_code_by_name(string n);
    for (int e = 1; e < NE; e++) begin
      dnb_pkg::err_code_e c = dnb_pkg::err_code_e'(e);
      if (c.name() == n) return e;
    end
    return -1;
  endfunction

  // Error events of every code on die d so far.
  function int unsigned all_errors(int d);
    int unsigned n = 0;
    for (int e = 1; e < NE; e++) n += mon[d].err_count[e];
    return n;
  endfunction

  // Check that neither die entered TRAINERROR.
  function void check_no_trainerror();
    for (int d = 0; d < 2; d++) begin
      rpt.check(mon[d].visits(dnb_pkg::LT_TRAINERROR) == 0, $sformatf(
                "die %0d went to TRAINERROR:%s", d, mon[d].trace_str()));
    end
  endfunction

  // Pulse CTRL.RETRAIN_REQ of die d for one cycle.
  task pulse_retrain(int d);
    @(negedge pif.lclk);
    pif.ctrl[d].retrain_req = 1'b1;
    @(negedge pif.lclk);
    pif.ctrl[d].retrain_req = 1'b0;
  endtask

  // End of test: checks of the whole run and the summaries.
  function void finish();
    for (int d = 0; d < 2; d++) begin
      for (int e = 1; e < NE; e++) begin
        if (!err_allowed[e]) begin
          rpt.check(mon[d].err_count[e] == 0, $sformatf(
                    "die %0d: %0d unexpected error events %s",
                    d,
                    mon[d].err_count[e],
                    dnb_pkg::err_code_e'(e)
                    ));
        end
      end
      rpt.info($sformatf("die %0d trace:%s", d, mon[d].trace_str()));
      rpt.info($sformatf(
               {
                 "die %0d: %0d training messages sent, %0d taken, %0d held, %0d taken ahead, ",
                 "%0d stale; %0d responses and %0d substate exits checked"
               },
               d,
               mon[d].msgs_sent,
               mon[d].msgs_taken,
               mon[d].held_msgs,
               mon[d].ahead_taken,
               mon[d].stale_taken,
               mon[d].rsp_checks,
               mon[d].exit_checks
               ));
      rpt.info($sformatf(
               "die %0d: %0d chunks sent, %0d checked at the partner", d, drv[d].sent, sb[d].checked
               ));
      mon[d].rpt.summary();
      sb[d].rpt.summary();
    end
    rpt.summary();
  endfunction
endclass
