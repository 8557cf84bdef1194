// Scenario "speed": speed degrade with PLL relock. At the highest rate the DUT's receiver
// finds so many lanes failed in MT_DATATRAIN (fewer than LANES/2 good left) that neither a
// spare nor half width helps: the DUT must go to MT_SPEEDIDLE one rate lower, change fe.rate,
// wait for the PLL relock (300 cycles in the PLL model, checked by the die monitor), and train
// at the lower rate (no errors there) to ACTIVE at full width.
class tb_ltsm_test_speed #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    state_e exp[$];
    int unsigned nfail = PL - CFG.LANES / 2 + 1;
    for (int unsigned i = 0; i < nfail; i++) env.phy.datatrain_mask[CFG.MAX_RATE][0][i] = 1'b1;
    env.partner.dut_rx_datatrain[CFG.MAX_RATE] = env.phy.datatrain_mask[CFG.MAX_RATE];
    seq_to_linkspeed(exp);
    seq_mt(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE - 1, 1'b0);
    env.rpt.check(
        env.mon.relock_checks >= 3, $sformatf(
        "%0d relock-checked responses, expected 3 (MB_CAL, 2 x MT_SPEEDIDLE)", env.mon.relock_checks
        ));
    env.rpt.check(env.mon.rate_changes >= 2, $sformatf(
                  "%0d rate changes on fe.rate", env.mon.rate_changes));
  endtask
endclass
