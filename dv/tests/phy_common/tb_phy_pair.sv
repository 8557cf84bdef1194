// PHY pair tests in the configuration CONFIG (a shipped one, "BBDFE" or "RFCTL", or a variant
// of tb_phy_cfg_pkg): two dies of dnb_phy, dnb_ltsm and dnb_sb_ctrl back to back through the
// front-end device models. The scenario is chosen with +test=NAME (basic, mixed, early,
// retrain, lanefail, recover, hardlane, crossed, vldfail, clkloss, sbfault, restart, latency,
// sbsweep, sbrestart, sbqueue, sbrate; classes tb_pair_test_* of dv/tests/phy_common, whose
// headers say what each checks). Prints TEST PASSED only if every check passed.
module tb_phy_pair #(
    parameter string CONFIG = "BBDFE"
);
  localparam dnb_cfg_pkg::dnb_cfg_t CFG = tb_phy_cfg_pkg::cfg_by_name(CONFIG);
  localparam string NAME = {"phy_pair_", CONFIG};

  tb_phy_pair_bench #(
      .CFG (CFG),
      .NAME(NAME)
  ) u_bench ();

  initial begin
    int unsigned seed;
    string test;
    tb_phy_pair_pkg::tb_pair_test_base #(CFG) t;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    $display("INFO %s test=%s seed=%0d", NAME, test, seed);
    wait (u_bench.env_ready);
    case (test)
      "basic": begin
        tb_phy_pair_pkg::tb_pair_test_basic #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "mixed": begin
        tb_phy_pair_pkg::tb_pair_test_mixed #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "early": begin
        tb_phy_pair_pkg::tb_pair_test_early #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "retrain": begin
        tb_phy_pair_pkg::tb_pair_test_retrain #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "lanefail": begin
        tb_phy_pair_pkg::tb_pair_test_lanefail #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "recover": begin
        tb_phy_pair_pkg::tb_pair_test_recover #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "hardlane": begin
        tb_phy_pair_pkg::tb_pair_test_hardlane #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "crossed": begin
        tb_phy_pair_pkg::tb_pair_test_crossed #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "vldfail": begin
        tb_phy_pair_pkg::tb_pair_test_vldfail #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "clkloss": begin
        tb_phy_pair_pkg::tb_pair_test_clkloss #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "sbfault": begin
        tb_phy_pair_pkg::tb_pair_test_sbfault #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "restart": begin
        tb_phy_pair_pkg::tb_pair_test_restart #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "latency": begin
        tb_phy_pair_pkg::tb_pair_test_latency #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "sbsweep": begin
        tb_phy_pair_pkg::tb_pair_test_sbsweep #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "sbrestart": begin
        tb_phy_pair_pkg::tb_pair_test_sbrestart #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "sbqueue": begin
        tb_phy_pair_pkg::tb_pair_test_sbqueue #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "sbrate": begin
        tb_phy_pair_pkg::tb_pair_test_sbrate #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      default: dnb_dv_pkg::dnb_dv_report::abort(NAME, {"unknown test ", test});
    endcase
    t.run();
    u_bench.env.finish();
    u_bench.done = 1'b1;
    dnb_dv_pkg::dnb_dv_report::final_report(NAME);
    $finish;
  end
endmodule
