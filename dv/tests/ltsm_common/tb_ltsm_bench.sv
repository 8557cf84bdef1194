// Bench of the LTSM tests: the training state machine dnb_ltsm alone at a 500 MHz link clock,
// with the PLL device model (dnb_fe_pll) on its rate and pll_lock, the forwarded clock lock
// following pll_lock (all modules), the adapter's RDI state request held by the environment,
// and the environment object `env` (tb_ltsm_env: partner die model on the sideband queues,
// logical PHY model on dnb_phy_ctrl_if), which the test reaches as u_bench.env once
// env_ready is set. A cycle watchdog stops a hung test; the test sets done when finished.
module tb_ltsm_bench #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL,
    parameter string NAME = "ltsm",
    parameter int unsigned MAX_CYCLES = 200000
) ();
  tb_pair_if pif ();
  dnb_phy_ctrl_if #(.CFG(CFG)) pc ();
  dnb_fe_if #(.CFG(CFG)) fe ();
  dnb_rdi_if #(.CFG(CFG)) rdi ();
  dnb_csr_if #(.CFG(CFG)) csr ();
  dnb_sb_msg_if sb_tx ();
  dnb_sb_msg_if sb_rx ();

  tb_ltsm_pkg::tb_ltsm_env #(CFG) env;
  bit env_ready;
  bit done;

  assign csr.ctrl = pif.ctrl[0];
  // Error sources other than the LTSM are absent here.
  assign csr.phy_err = '0;
  assign csr.sb_err = '0;
  assign fe.rx_clk_lock = {CFG.NUM_MODULES{fe.pll_lock}};

  initial begin
    pif.lclk = 1'b0;
    forever #1000ps pif.lclk = ~pif.lclk;
  end

  initial begin
    pif.sbclk = 1'b0;
    pif.lrst_n = 1'b0;
    pif.sbrst_n = 1'b0;
    env_ready = 1'b0;
    done = 1'b0;
    env = new(NAME, pif, rdi, csr, pc, fe, sb_tx, sb_rx);
    u_pll.set_cfg(env.pll);
    env_ready = 1'b1;
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(MAX_CYCLES),
      .NAME      (NAME)
  ) u_watchdog (
      .clk_i (pif.lclk),
      .done_i(done)
  );

  dnb_fe_pll #(
      .NUM_MODULES(CFG.NUM_MODULES)
  ) u_pll (
      .clk_i     (pif.lclk),
      .rst_ni    (pif.lrst_n),
      .rate_i    (fe.rate),
      .tx_eq_i   (fe.tx_eq),
      .rx_eq_i   (fe.rx_eq),
      .pll_lock_o(fe.pll_lock)
  );

  dnb_ltsm #(
      .CFG(CFG)
  ) u_dut (
      .clk_i (pif.lclk),
      .rst_ni(pif.lrst_n),
      .phy   (pc.ltsm),
      .fe    (fe.ltsm),
      .rdi   (rdi.ltsm),
      .sb_tx (sb_tx.src),
      .sb_rx (sb_rx.dst),
      .csr   (csr.ltsm)
  );
endmodule
