// Scenario "basic": random lane skew of 0..MAX_SKEW words on every lane (valid lane included)
// in both directions; both dies train to ACTIVE at the highest rate and full width with no
// failed lane, then carry 3,000 random RDI chunks each way, checked by the scoreboards.
class tb_pair_test_basic #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    int unsigned skew = MAX_SKEW;
    void'($value$plusargs("max_skew=%d", skew));
    env.ch[0].random_skew(M, PL, skew);
    env.ch[1].random_skew(M, PL, skew);
    train(cycles);
    $display("MEASURED phy_pair train_cycles %0d", cycles);
    env.check_trained(CFG.MAX_RATE, 1'b0);
    for (int m = 0; m < M; m++) begin
      env.check_lane_fail(0, m, '0);
      env.check_lane_fail(1, m, '0);
    end
    env.traffic(3000);
    env.check_trained(CFG.MAX_RATE, 1'b0);
  endtask
endclass
