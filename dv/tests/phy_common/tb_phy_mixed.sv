// Mixed-pair tests: die A in configuration CONFIG_A and die B in CONFIG_B (names of
// tb_phy_cfg_pkg: a shipped configuration or a variant with another MAX_RATE or module
// count), each dnb_phy + dnb_ltsm + dnb_sb_ctrl, back to back through the front-end device
// models. Runs the scenario of tb_mixed_test (+expect=mismatch: the specified MB_PARAM failure;
// +expect=train: training to the lower rate, then byte-stream data checks). Prints TEST PASSED
// only if every check passed.
module tb_phy_mixed #(
    parameter string CONFIG_A = "RFCTL",
    parameter string CONFIG_B = "RFCTL"
);
  localparam dnb_cfg_pkg::dnb_cfg_t CFG_A = tb_phy_cfg_pkg::cfg_by_name(CONFIG_A);
  localparam dnb_cfg_pkg::dnb_cfg_t CFG_B = tb_phy_cfg_pkg::cfg_by_name(CONFIG_B);
  localparam string NAME = {"phy_mixed_", CONFIG_A, "_", CONFIG_B};

  tb_phy_mixed_bench #(
      .CFG_A(CFG_A),
      .CFG_B(CFG_B),
      .NAME (NAME)
  ) u_bench ();

  initial begin
    int unsigned seed;
    tb_phy_pair_pkg::tb_mixed_test #(CFG_A, CFG_B) t;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO %s seed=%0d", NAME, seed);
    wait (u_bench.env_ready);
    t = new(u_bench.env);
    t.run();
    u_bench.env.finish();
    u_bench.done = 1'b1;
    dnb_dv_pkg::dnb_dv_report::final_report(NAME);
    $finish;
  end
endmodule
