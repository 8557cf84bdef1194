// Scenario "width": width degrade. In the first MT_DATATRAIN the DUT's receiver finds
// SPARES+1 data lanes failed (PHY model), more than the spares can replace; the DUT must report
// them, report its result bad in MT_LINKSPEED, go to MT_REPAIR choosing half width, go round
// MT_SPEEDIDLE .. MT_LINKSPEED again at the same rate (the failed lanes now out of use), and
// reach ACTIVE at half width.
class tb_ltsm_test_width #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    state_e exp[$];
    for (int unsigned i = 0; i <= CFG.SPARES; i++) begin
      env.phy.datatrain_mask[CFG.MAX_RATE][0][2+3*i] = 1'b1;
    end
    env.partner.dut_rx_datatrain[CFG.MAX_RATE] = env.phy.datatrain_mask[CFG.MAX_RATE];
    seq_to_linkspeed(exp);
    exp.push_back(dnb_pkg::LT_MT_REPAIR);
    seq_mt(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE, 1'b1);
    env.rpt.check(env.csr.ltsm_lane_fail[0] == env.phy.datatrain_mask[CFG.MAX_RATE][0], $sformatf(
                  "status lane fail %h, expected %h",
                  env.csr.ltsm_lane_fail[0],
                  env.phy.datatrain_mask[CFG.MAX_RATE][0]
                  ));
  endtask
endclass
