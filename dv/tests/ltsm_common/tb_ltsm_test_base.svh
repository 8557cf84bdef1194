// Base of the LTSM scenarios: the environment and the expected state sequences of the link
// training section. A scenario overrides run().
virtual class tb_ltsm_test_base #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  localparam int unsigned TRAIN_MAX = 60000;
  typedef dnb_pkg::ltsm_state_e state_e;

  tb_ltsm_env #(CFG) env;

  function new(tb_ltsm_env#(CFG) e);
    env = e;
  endfunction

  pure virtual task run();

  // SBINIT to the end of the first MT_LINKSPEED.
  static function void seq_to_linkspeed(ref state_e q[$]);
    q.push_back(dnb_pkg::LT_SBINIT);
    q.push_back(dnb_pkg::LT_MB_PARAM);
    q.push_back(dnb_pkg::LT_MB_CAL);
    q.push_back(dnb_pkg::LT_MB_REPAIRCLK);
    q.push_back(dnb_pkg::LT_MB_REPAIRVAL);
    q.push_back(dnb_pkg::LT_MB_REVERSAL);
    q.push_back(dnb_pkg::LT_MB_REPAIRMB);
    seq_mt(q);
  endfunction

  // One pass of MT_SPEEDIDLE .. MT_LINKSPEED.
  static function void seq_mt(ref state_e q[$]);
    q.push_back(dnb_pkg::LT_MT_SPEEDIDLE);
    q.push_back(dnb_pkg::LT_MT_DESKEW);
    q.push_back(dnb_pkg::LT_MT_DATATRAIN);
    q.push_back(dnb_pkg::LT_MT_LINKSPEED);
  endfunction

  static function void seq_end(ref state_e q[$]);
    q.push_back(dnb_pkg::LT_LINKINIT);
    q.push_back(dnb_pkg::LT_ACTIVE);
  endfunction

  // Train to ACTIVE and check the state graph, rate and width.
  task train_check(state_e exp[$], int unsigned rate, bit half);
    int unsigned cycles;
    env.start();
    env.wait_state(dnb_pkg::LT_ACTIVE, TRAIN_MAX, cycles);
    repeat (4) @(posedge env.pif.lclk);
    $display("MEASURED ltsm train_cycles %0d", cycles);
    env.check_trace(exp);
    env.check_active(rate, half);
    env.rpt.check(env.mon.relock_checks >= 2, "MB_CAL and MT_SPEEDIDLE responses not seen");
  endtask
endclass
