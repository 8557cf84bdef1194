// Scenario "pm_l2": L2 and its exit (link training section, L2). After training to ACTIVE the
// adapter side (the test, on the RDI) asks for L2; the partner accepts. The DUT must report
// RDI_L2 with the mainband off and stay in L2 (no substate timer) until RDI_REQ_RESET, then go
// to RESET, and, once the request is withdrawn with LINK_EN set, train again from SBINIT to
// ACTIVE (the partner starts over on the DUT's SBINIT request).
class tb_ltsm_test_pm_l2 #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  localparam int unsigned XCHG_MAX = 5000;  // cycles an L2 exchange may take

  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    state_e exp[$];
    int unsigned c;
    int unsigned tmo = env.pif.ctrl[0].train_timeout;
    seq_to_linkspeed(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE, 1'b0);
    env.rdi.state_req = dnb_pkg::RDI_REQ_L2;
    env.wait_state(dnb_pkg::LT_L2, 100, c);
    @(negedge env.pif.lclk);
    env.rdi.state_req = dnb_pkg::RDI_REQ_NOP;
    exp.push_back(dnb_pkg::LT_L2);
    c = 0;
    while (env.rdi.state_sts != dnb_pkg::RDI_L2 && c < XCHG_MAX) begin
      @(posedge env.pif.lclk);
      c++;
    end
    env.rpt.check(
        env.rdi.state_sts == dnb_pkg::RDI_L2, $sformatf(
        "state_sts %s %0d cycles after L2 entry, expected RDI_L2", env.rdi.state_sts.name(), c));
    env.rpt.check(env.pc.tx_mode == dnb_pkg::TXM_OFF, $sformatf(
                  "PHY tx_mode %s in L2", env.pc.tx_mode.name()));
    // Longer than the substate timeout: L2 is a resting state.
    repeat (tmo + 100) @(posedge env.pif.lclk);
    env.rpt.check(
        env.csr.ltsm_state == dnb_pkg::LT_L2, $sformatf(
        "DUT in %s after %0d cycles in L2, expected L2", env.csr.ltsm_state.name(), tmo + 100));
    env.rdi.state_req = dnb_pkg::RDI_REQ_RESET;
    env.wait_state(dnb_pkg::LT_RESET, 100, c);
    exp.push_back(dnb_pkg::LT_RESET);
    repeat (10) @(posedge env.pif.lclk);
    env.rdi.state_req = dnb_pkg::RDI_REQ_NOP;
    seq_to_linkspeed(exp);
    seq_end(exp);
    env.wait_state(dnb_pkg::LT_ACTIVE, TRAIN_MAX, c);
    repeat (4) @(posedge env.pif.lclk);
    env.check_trace(exp);
    env.check_active(CFG.MAX_RATE, 1'b0);
  endtask
endclass
