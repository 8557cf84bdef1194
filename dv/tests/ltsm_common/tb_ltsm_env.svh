// Environment of the LTSM tests: the DUT (dnb_ltsm) with the partner die model on its training
// sideband queues, the logical PHY model on dnb_phy_ctrl_if, the PLL model (dnb_fe_pll, in the
// bench) and the die monitor of the PHY pair tests (sideband order, PLL relock, state trace,
// error events). Scenarios (tb_ltsm_test_*) set the models, call start() and check.
class tb_ltsm_env #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
);
  localparam int unsigned NE = dnb_pkg::NUM_ERR;
  typedef dnb_pkg::ltsm_state_e state_e;

  virtual tb_pair_if                         pif;
  virtual dnb_rdi_if #(.CFG(CFG))            rdi;
  virtual dnb_csr_if #(.CFG(CFG))            csr;
  virtual dnb_phy_ctrl_if #(.CFG(CFG))       pc;
  virtual dnb_fe_if #(.CFG(CFG))             fe;
  dnb_dv_pkg::dnb_dv_report                  rpt;
  tb_ltsm_partner #(CFG)                     partner;
  tb_ltsm_phy_model #(CFG)                   phy;
  tb_phy_pair_pkg::tb_phy_die_monitor #(CFG) mon;
  dnb_fe_pkg::dnb_fe_pll_cfg                 pll;
  bit                                        err_allowed[NE];

  function new(string n, virtual tb_pair_if p, virtual dnb_rdi_if #(.CFG(CFG)) r,
               virtual dnb_csr_if #(.CFG(CFG)) c, virtual dnb_phy_ctrl_if #(.CFG(CFG)) ph,
               virtual dnb_fe_if #(.CFG(CFG)) f, virtual dnb_sb_msg_if tx,
               virtual dnb_sb_msg_if rx);
    pif = p;
    rdi = r;
    csr = c;
    pc = ph;
    fe = f;
    rpt = new(n);
    partner = new({n, ".partner"}, tx, rx, p);
    phy = new(ph, c, p);
    mon = new({n, ".mon"}, 0, p, c, f, rx, tx);
    pll = new();
    pll.relock_cycles = 300;
    pif.ctrl[0] = tb_phy_pair_pkg::tb_phy_pair_env#(CFG)::default_ctrl();
    pif.ctrl[1] = pif.ctrl[0];
    foreach (err_allowed[e]) err_allowed[e] = 1'b0;
  endfunction

  task start();
    pif.lrst_n = 1'b0;
    pif.sbrst_n = 1'b0;
    rdi.state_req = dnb_pkg::RDI_REQ_NOP;
    fork
      partner.run();
      phy.run();
      mon.run();
    join_none
    repeat (20) @(posedge pif.lclk);
    @(negedge pif.lclk);
    pif.lrst_n  = 1'b1;
    pif.sbrst_n = 1'b1;
  endtask

  // Wait until the DUT is in state s; returns the cycles waited; fails after max_cycles.
  task wait_state(state_e s, int unsigned max_cycles, output int unsigned cycles);
    cycles = 0;
    while (csr.ltsm_state != s) begin
      @(posedge pif.lclk);
      cycles++;
      if (cycles >= max_cycles) begin
        rpt.error($sformatf(
                  "DUT not in %s after %0d cycles (in %s; trace%s)",
                  s.name(),
                  cycles,
                  csr.ltsm_state.name(),
                  mon.trace_str()
                  ));
        return;
      end
    end
  endtask

  // The DUT's states from reset must be exactly exp (RESET excluded).
  function void check_trace(state_e exp[$]);
    string e = "";
    bit same = (mon.trace.size() == exp.size());
    foreach (exp[i]) begin
      e = {e, " ", exp[i].name()};
      if (same && mon.trace[i] != exp[i]) same = 1'b0;
    end
    rpt.check(same, $sformatf("state graph:%s, expected%s", mon.trace_str(), e));
  endfunction

  function void check_active(int unsigned rate, bit half);
    rpt.check(rdi.state_sts == dnb_pkg::RDI_ACTIVE, $sformatf("state_sts %s", rdi.state_sts.name()
              ));
    rpt.check(rdi.rate == 2'(rate) && fe.rate == 2'(rate) && csr.ltsm_rate == 2'(rate), $sformatf(
              "rate RDI %0d fe %0d status %0d, expected %0d", rdi.rate, fe.rate, csr.ltsm_rate, rate
              ));
    rpt.check(rdi.half_width == half && pc.half_width == half && csr.ltsm_half_width == half,
              $sformatf(
              "half width RDI %0b PHY %0b status %0b, expected %0b",
              rdi.half_width,
              pc.half_width,
              csr.ltsm_half_width,
              half
              ));
    rpt.check(pc.tx_mode == dnb_pkg::TXM_DATA, $sformatf(
              "PHY tx_mode %s in ACTIVE", pc.tx_mode.name()));
    rpt.check(pc.reverse == partner.rev_found, $sformatf(
              "PHY reverse %b, the partner reported %b", pc.reverse, partner.rev_found));
    rpt.check(phy.lfsr_resets >= 1, "no lfsr_reset pulse before ACTIVE");
  endfunction

  function void finish();
    for (int e = 1; e < NE; e++) begin
      if (!err_allowed[e]) begin
        rpt.check(mon.err_count[e] == 0, $sformatf(
                  "%0d unexpected error events %s", mon.err_count[e], dnb_pkg::err_code_e'(e)));
      end
    end
    rpt.info($sformatf("DUT trace:%s", mon.trace_str()));
    rpt.info($sformatf(
             "%0d messages sent, %0d taken, %0d held, %0d stale",
             mon.msgs_sent,
             mon.msgs_taken,
             mon.held_msgs,
             mon.stale_taken
             ));
    mon.rpt.summary();
    partner.rpt.summary();
    rpt.summary();
  endfunction
endclass
