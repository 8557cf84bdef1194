// LTSM tests in the configuration CONFIG (a shipped one, "BBDFE" or "RFCTL", or a variant of
// tb_phy_cfg_pkg such as "RFCTL_R3"): dnb_ltsm against the partner die model and the logical
// PHY model.
// The scenario is chosen with +test=NAME (basic, early, stale, timeout, width, speed,
// lanefail, partner_te, speed_fail, pm, pm_refuse, pm_l2, resend; classes tb_ltsm_test_* of
// dv/tests/ltsm_common, whose headers say what each checks). Prints TEST PASSED only if
// every check passed.
module tb_ltsm #(
    parameter string CONFIG = "BBDFE"
);
  localparam dnb_cfg_pkg::dnb_cfg_t CFG = tb_phy_cfg_pkg::cfg_by_name(CONFIG);
  localparam string NAME = {"ltsm_", CONFIG};

  tb_ltsm_bench #(
      .CFG (CFG),
      .NAME(NAME)
  ) u_bench ();

  initial begin
    int unsigned seed;
    string test;
    tb_ltsm_pkg::tb_ltsm_test_base #(CFG) t;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    $display("INFO %s test=%s seed=%0d", NAME, test, seed);
    wait (u_bench.env_ready);
    case (test)
      "basic": begin
        tb_ltsm_pkg::tb_ltsm_test_basic #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "early": begin
        tb_ltsm_pkg::tb_ltsm_test_early #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "stale": begin
        tb_ltsm_pkg::tb_ltsm_test_stale #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "timeout": begin
        tb_ltsm_pkg::tb_ltsm_test_timeout #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "width": begin
        tb_ltsm_pkg::tb_ltsm_test_width #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "speed": begin
        tb_ltsm_pkg::tb_ltsm_test_speed #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "lanefail": begin
        tb_ltsm_pkg::tb_ltsm_test_lanefail #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "partner_te": begin
        tb_ltsm_pkg::tb_ltsm_test_partner_te #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "speed_fail": begin
        tb_ltsm_pkg::tb_ltsm_test_speed_fail #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "pm": begin
        tb_ltsm_pkg::tb_ltsm_test_pm #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "pm_refuse": begin
        tb_ltsm_pkg::tb_ltsm_test_pm_refuse #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "pm_l2": begin
        tb_ltsm_pkg::tb_ltsm_test_pm_l2 #(CFG) tt;
        tt = new(u_bench.env);
        t  = tt;
      end
      "resend": begin
        tb_ltsm_pkg::tb_ltsm_test_resend #(CFG) tt;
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
