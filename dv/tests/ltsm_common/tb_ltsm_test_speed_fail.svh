// Scenario "speed_fail": MT_LINKSPEED failure at the lowest rate. At every rate of the ladder
// the DUT's receiver finds more lanes failed in MT_DATATRAIN than half width leaves (fewer than
// LANES/2 good), so neither a spare nor half width helps: the DUT must step down the ladder
// (MT_SPEEDIDLE one rate lower each time) and, at rate 0 with no lower rate, leave
// MT_LINKSPEED for TRAINERROR (link training section, MT_LINKSPEED exit: else TRAINERROR) with
// ERR_TRAIN_FAIL and no timeout, send one TRAINERROR message whose info[7:0] is MT_LINKSPEED,
// and report RDI_LINKERROR.
class tb_ltsm_test_speed_fail #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    state_e exp[$];
    int unsigned c;
    int unsigned nfail = PL - CFG.LANES / 2 + 1;
    for (int unsigned r = 0; r <= CFG.MAX_RATE; r++) begin
      for (int unsigned i = 0; i < nfail; i++) env.phy.datatrain_mask[r][0][i] = 1'b1;
      env.partner.dut_rx_datatrain[r] = env.phy.datatrain_mask[r];
    end
    env.err_allowed[dnb_pkg::ERR_TRAIN_FAIL] = 1'b1;
    seq_to_linkspeed(exp);
    for (int unsigned r = 0; r < CFG.MAX_RATE; r++) seq_mt(exp);
    exp.push_back(dnb_pkg::LT_TRAINERROR);
    env.start();
    env.wait_state(dnb_pkg::LT_TRAINERROR, TRAIN_MAX, c);
    repeat (20) @(posedge env.pif.lclk);
    env.check_trace(exp);
    env.rpt.check(env.rdi.state_sts == dnb_pkg::RDI_LINKERROR, $sformatf(
                  "state_sts %s in TRAINERROR", env.rdi.state_sts.name()));
    env.rpt.check(env.csr.ltsm_rate == 2'd0, $sformatf(
                  "rate %0d in TRAINERROR, expected 0 (the lowest)", env.csr.ltsm_rate));
    env.rpt.check(env.mon.err_count[dnb_pkg::ERR_TRAIN_FAIL] == 1, $sformatf(
                  "%0d ERR_TRAIN_FAIL events", env.mon.err_count[dnb_pkg::ERR_TRAIN_FAIL]));
    env.rpt.check(env.mon.err_count[dnb_pkg::ERR_TRAIN_TIMEOUT] == 0,
                  "TRAINERROR by timeout instead of the MT_LINKSPEED result");
    env.rpt.check(env.partner.trainerrors_rx == 1, $sformatf(
                  "%0d TRAINERROR messages sent", env.partner.trainerrors_rx));
    env.rpt.check(env.partner.trainerror_info[7:0] == 8'(dnb_pkg::LT_MT_LINKSPEED), $sformatf(
                  "TRAINERROR info %0d, expected %0d (MT_LINKSPEED)",
                  env.partner.trainerror_info[7:0],
                  dnb_pkg::LT_MT_LINKSPEED
                  ));
  endtask
endclass
