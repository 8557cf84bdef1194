// Scenario "pm": the L1 exits of the link training section. After training to ACTIVE the
// adapter side (the test, on the RDI) asks for L1 twice, and the partner accepts: (1) the DUT
// must report RDI_L1 with the mainband off, and on the partner's RETRAIN request leave L1 for
// RETRAIN and train back to ACTIVE through MT_SPEEDIDLE .. LINKINIT; (2) then RDI_REQ_RESET
// in L1: the DUT must go to RESET (and stay there while the request holds). The state trace
// must be exactly that. The refused exchange is scenario "pm_refuse".
class tb_ltsm_test_pm #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  localparam int unsigned XCHG_MAX = 5000;  // cycles an L1 exchange may take

  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  // Ask for L1 on the RDI until the DUT enters it.
  task ask_l1();
    int unsigned c;
    env.rdi.state_req = dnb_pkg::RDI_REQ_L1;
    env.wait_state(dnb_pkg::LT_L1, 100, c);
    @(negedge env.pif.lclk);
    env.rdi.state_req = dnb_pkg::RDI_REQ_NOP;
  endtask

  // Wait until the DUT reports RDI_L1 (its exchange done); fails after XCHG_MAX cycles.
  task wait_l1_sts();
    int unsigned c = 0;
    while (env.rdi.state_sts != dnb_pkg::RDI_L1 && c < XCHG_MAX) begin
      @(posedge env.pif.lclk);
      c++;
    end
    env.rpt.check(
        env.rdi.state_sts == dnb_pkg::RDI_L1, $sformatf(
        "state_sts %s %0d cycles after L1 entry, expected RDI_L1", env.rdi.state_sts.name(), c));
  endtask

  task run();
    state_e exp[$];
    int unsigned c;
    seq_to_linkspeed(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE, 1'b0);
    // (1) Accepted, left by the partner's RETRAIN request.
    ask_l1();
    exp.push_back(dnb_pkg::LT_L1);
    wait_l1_sts();
    env.rpt.check(env.pc.tx_mode == dnb_pkg::TXM_OFF, $sformatf(
                  "PHY tx_mode %s in L1", env.pc.tx_mode.name()));
    env.partner.retrain();
    env.wait_state(dnb_pkg::LT_RETRAIN, 1000, c);
    exp.push_back(dnb_pkg::LT_RETRAIN);
    seq_mt(exp);
    seq_end(exp);
    env.wait_state(dnb_pkg::LT_ACTIVE, TRAIN_MAX, c);
    repeat (4) @(posedge env.pif.lclk);
    env.check_active(CFG.MAX_RATE, 1'b0);
    // (2) Reset in L1.
    ask_l1();
    exp.push_back(dnb_pkg::LT_L1);
    wait_l1_sts();
    env.rdi.state_req = dnb_pkg::RDI_REQ_RESET;
    env.wait_state(dnb_pkg::LT_RESET, 100, c);
    exp.push_back(dnb_pkg::LT_RESET);
    repeat (100) @(posedge env.pif.lclk);
    env.rpt.check(env.csr.ltsm_state == dnb_pkg::LT_RESET, $sformatf(
                  "DUT in %s, expected RESET while RDI_REQ_RESET holds", env.csr.ltsm_state.name()
                  ));
    env.check_trace(exp);
  endtask
endclass
