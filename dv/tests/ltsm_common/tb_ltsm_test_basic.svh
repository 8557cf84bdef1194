// Scenario "basic": the partner and the PHY model report every check good; the DUT must walk
// the state graph SBINIT .. MB_REPAIRMB, MT_SPEEDIDLE .. MT_LINKSPEED, LINKINIT, ACTIVE once,
// at the highest rate and full width, with the PLL relock waited for (the PLL model relocks in
// 300 cycles, longer than relock_time 64), the partner's checks of every DUT message passing.
class tb_ltsm_test_basic #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    state_e exp[$];
    seq_to_linkspeed(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE, 1'b0);
  endtask
endclass
