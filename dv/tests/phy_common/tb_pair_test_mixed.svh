// Scenario "mixed": a pair with different maximum rates and widths. Die B caps its rate one
// step below the configuration's highest (CTRL.RATE_CAP) and die A offers half width only
// (CTRL.HALF_WIDTH_CAP); both must train to the lower rate and to half width (link training
// section, MB_PARAM), with the PLL relock waited for after the rate change, and carry random
// data lane-accurately at that rate and width. The PLL model relocks in 300 cycles, longer than
// relock_time (64), so the LTSMs must wait for pll_lock itself. +cap=N sets die B's RATE_CAP
// to rate index N instead (at MAX_RATE 3, cap 0 runs a lane word every 8th cycle).
class tb_pair_test_mixed #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    int unsigned low = CFG.MAX_RATE - 1;
    void'($value$plusargs("cap=%d", low));
    env.pif.ctrl[1].rate_cap = 2'(low);
    env.pif.ctrl[0].half_width_cap = 1'b1;
    env.pll[0].relock_cycles = 300;
    env.pll[1].relock_cycles = 300;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    train(cycles);
    $display("MEASURED phy_pair mixed_train_cycles %0d", cycles);
    env.check_trained(low, 1'b1);
    for (int d = 0; d < 2; d++) begin
      env.rpt.check(env.mon[d].relock_checks >= 1, $sformatf(
                    "die %0d: no MB_CAL/MT_SPEEDIDLE response seen", d));
    end
    env.traffic(2000);
    env.check_trained(low, 1'b1);
  endtask
endclass
