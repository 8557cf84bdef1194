// tb_prot_bench: two dies' protocol layers (tb_prot_die: TX and RX bridge with tracker) joined
// through the FDI loopback model (tb_prot_fdi_loop: FLIT_NUM flits per FLIT_DEN cycles, credits
// in flit headers with 256-byte flits, else in CTRL flits), with the AXI4 and stream agents of
// dv/agents/axi on all eight ports, protocol checkers on each, and the environment tb_prot_env.
// Clocks: lclk with half period LCLK_HALF_PS, aclk with half period +aclk_half_ps (default
// ACLK_HALF_PS) starting after +aclk_phase_ps; both dies share them. Resets are held for 8
// cycles of the slower clock. arst_die_n[d] is die d's AXI-domain reset (its bridges' and
// tracker's aclk reset and its agents' ports): arst_n, or low while the test sets
// arst_hold[d] (a reset of that die's AXI clock domain alone, as an SoC fabric reset does).
// The test drives link_up and reads env, counts and cycles through the hierarchy; done stops
// the watchdog.
module tb_prot_bench #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG           = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter int unsigned           DELAY         = 14,
    parameter int unsigned           FLIT_NUM      = 1,
    parameter int unsigned           FLIT_DEN      = 1,
    parameter int unsigned           LCLK_HALF_PS  = 1000,
    parameter int unsigned           ACLK_HALF_PS  = 1130,
    parameter int unsigned           MAX_CYCLES    = 400000,
    parameter bit                    KEEP_CHECK_IN = 1'b1,
    parameter string                 NAME          = "prot"
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;

  localparam int unsigned IDW = CFG.AXI_ID_BITS;
  localparam int unsigned TAGW = tag_bits(CFG);
  localparam int unsigned AW = CFG.AXI_ADDR_BITS;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;

  typedef tb_prot_env#(
      .IDW (IDW),
      .TAGW(TAGW),
      .AW  (AW),
      .DW  (DW)
  ) env_t;

  logic                          aclk;
  logic                          lclk;
  logic                          arst_n;
  logic                          arst_hold     [2];
  logic                          arst_die_n    [2];
  logic                          lrst_n;
  logic                          link_up;
  logic                          done;
  logic                          env_ready;
  int unsigned                   aclk_half_ps;
  int unsigned                   aclk_phase_ps;
  env_t                          env;
  longint unsigned               lcyc;
  longint unsigned               acyc;
  int unsigned                   n_err_proto   [2];
  int unsigned                   n_err_loss    [2];

  logic            [NUM_ERR-1:0] err_tx        [2];
  logic            [NUM_ERR-1:0] err_rx        [2];

  dnb_fdi_if #(.CFG(CFG)) fdi[2] ();

  tb_prot_fdi_loop #(
      .CFG        (CFG),
      .DELAY      (DELAY),
      .FLIT_NUM   (FLIT_NUM),
      .FLIT_DEN   (FLIT_DEN),
      .HDR_CREDITS(dnb_cfg_pkg::fmt256_supported(CFG))
  ) u_loop (
      .clk_i    (lclk),
      .rst_ni   (lrst_n),
      .link_up_i(link_up),
      .fdi_a    (fdi[0]),
      .fdi_b    (fdi[1])
  );

  for (genvar d = 0; d < 2; d++) begin : g_die
    // A synchronous reset: it changes only just after a rising edge of aclk.
    assign arst_die_n[d] = arst_n && !arst_hold[d];

    dnb_axi_if #(
        .ID_BITS  (IDW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW)
    ) s_axi ();
    dnb_axi_if #(
        .ID_BITS  (TAGW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW)
    ) m_axi ();
    dnb_axis_if #(.DATA_BITS(DW)) s_axis ();
    dnb_axis_if #(.DATA_BITS(DW)) m_axis ();
    dnb_axi_vif #(
        .ID_BITS  (IDW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW)
    ) s_vif (
        .clk_i (aclk),
        .rst_ni(arst_die_n[d])
    );
    dnb_axi_vif #(
        .ID_BITS  (TAGW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW)
    ) m_vif (
        .clk_i (aclk),
        .rst_ni(arst_die_n[d])
    );
    dnb_axis_vif #(
        .DATA_BITS(DW)
    ) si_vif (
        .clk_i (aclk),
        .rst_ni(arst_die_n[d])
    );
    dnb_axis_vif #(
        .DATA_BITS(DW)
    ) so_vif (
        .clk_i (aclk),
        .rst_ni(arst_die_n[d])
    );

    dnb_axi_vif_conn_mgr u_conn_s (
        .vif(s_vif),
        .dut(s_axi)
    );
    dnb_axi_vif_conn_sub u_conn_m (
        .vif(m_vif),
        .dut(m_axi)
    );
    dnb_axis_vif_conn_src u_conn_si (
        .vif(si_vif),
        .dut(s_axis)
    );
    dnb_axis_vif_conn_dst u_conn_so (
        .vif(so_vif),
        .dut(m_axis)
    );

    dnb_axi_vif_chk #(
        .ID_BITS  (IDW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW),
        .NAME     ($sformatf("die%0d.s_axi", d))
    ) u_chk_s (
        .vif(s_vif)
    );
    dnb_axi_vif_chk #(
        .ID_BITS  (TAGW),
        .ADDR_BITS(AW),
        .DATA_BITS(DW),
        .NAME     ($sformatf("die%0d.m_axi", d))
    ) u_chk_m (
        .vif(m_vif)
    );
    dnb_axis_vif_chk #(
        .DATA_BITS (DW),
        .CHECK_KEEP(KEEP_CHECK_IN),
        .NAME      ($sformatf("die%0d.s_axis", d))
    ) u_chk_si (
        .vif(si_vif)
    );
    // The output may close a packet cut by a link loss with the abort beat.
    dnb_axis_vif_chk #(
        .DATA_BITS(DW),
        .ABORT_OK (1'b1),
        .NAME     ($sformatf("die%0d.m_axis", d))
    ) u_chk_so (
        .vif(so_vif)
    );

    tb_prot_die #(
        .CFG(CFG)
    ) u_die (
        .clk_a_i (aclk),
        .rst_a_ni(arst_die_n[d]),
        .clk_l_i (lclk),
        .rst_l_ni(lrst_n),
        .s_axi   (s_axi),
        .m_axi   (m_axi),
        .s_axis  (s_axis),
        .m_axis  (m_axis),
        .fdi     (fdi[d]),
        .err_tx_o(err_tx[d]),
        .err_rx_o(err_rx[d])
    );
  end

  dnb_dv_watchdog #(
      .MAX_CYCLES(MAX_CYCLES),
      .NAME      (NAME)
  ) u_watchdog (
      .clk_i (lclk),
      .done_i(done)
  );

  // Clocks and resets.
  initial begin
    lclk = 1'b0;
    forever #(LCLK_HALF_PS * 1ps) lclk = ~lclk;
  end

  initial begin
    if (!$value$plusargs("aclk_half_ps=%d", aclk_half_ps)) aclk_half_ps = ACLK_HALF_PS;
    if (!$value$plusargs("aclk_phase_ps=%d", aclk_phase_ps)) aclk_phase_ps = 370;
    aclk = 1'b0;
    #(aclk_phase_ps * 1ps);
    forever #(aclk_half_ps * 1ps) aclk = ~aclk;
  end

  initial begin
    lcyc = 0;
    acyc = 0;
    for (int d = 0; d < 2; d++) begin
      n_err_proto[d] = 0;
      n_err_loss[d]  = 0;
    end
  end

  always @(posedge lclk) begin
    lcyc <= lcyc + 1;
    for (int d = 0; d < 2; d++) begin
      if (lrst_n && (err_tx[d][ERR_PROTO] || err_rx[d][ERR_PROTO])) n_err_proto[d]++;
      if (lrst_n && err_rx[d][ERR_AXI_LINKLOSS]) n_err_loss[d]++;
    end
  end

  always @(posedge aclk) acyc <= acyc + 1;

  // Reset both domains, then build the environment and start it.
  initial begin
    done = 1'b0;
    env_ready = 1'b0;
    link_up = 1'b0;
    arst_n = 1'b0;
    arst_hold[0] = 1'b0;
    arst_hold[1] = 1'b0;
    lrst_n = 1'b0;
    env = new(
        g_die[0].s_vif,
        g_die[1].s_vif,
        g_die[0].m_vif,
        g_die[1].m_vif,
        g_die[0].si_vif,
        g_die[1].si_vif,
        g_die[0].so_vif,
        g_die[1].so_vif,
        CFG.OUTSTANDING
    );
    fork
      env.run();
    join_none
    repeat (8) @(posedge aclk);
    repeat (8) @(posedge lclk);
    @(posedge aclk) arst_n <= 1'b1;
    @(posedge lclk) lrst_n <= 1'b1;
    repeat (4) @(posedge lclk);
    env_ready = 1'b1;
  end

  // Wait until reset is over and the environment runs. The flag is read only after clock edges:
  // at time 0 it still holds its random initial value.
  task automatic wait_ready();
    do @(posedge lclk); while (env_ready !== 1'b1);
  endtask

  // Wait for the environment to go quiet (every request answered, every beat arrived), at most
  // max_cycles AXI cycles; 1 when it did.
  task automatic wait_quiet(longint unsigned max_cycles, output bit ok);
    longint unsigned t0 = acyc;
    ok = 0;
    while (acyc - t0 < max_cycles) begin
      @(posedge aclk);
      if (env.quiet()) begin
        ok = 1;
        break;
      end
    end
  endtask
endmodule
