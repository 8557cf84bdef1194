// Scenario "pm_refuse": an L1 exchange the partner refuses (link training section, L1: a
// response with info[0] = 0 returns to ACTIVE; the state reported stays RDI_ACTIVE until the
// exchange is done). After training to ACTIVE the adapter side (the test, on the RDI) asks
// for L1 and the partner answers info[0] = 0: the DUT must return to ACTIVE without ever
// reporting RDI_L1 (the adapter enters LS_L1 on RDI_L1) or turning the mainband off, and then
// take a new L1 request, which the partner accepts: RDI_L1 with the mainband off.
class tb_ltsm_test_pm_refuse #(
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

  task run();
    state_e exp[$];
    int unsigned c;
    bit saw_l1_sts = 1'b0;
    bit saw_off = 1'b0;
    seq_to_linkspeed(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE, 1'b0);
    env.partner.pm_accept = 1'b0;
    ask_l1();
    exp.push_back(dnb_pkg::LT_L1);
    c = 0;
    while (env.csr.ltsm_state != dnb_pkg::LT_ACTIVE && c < XCHG_MAX) begin
      @(posedge env.pif.lclk);
      if (env.rdi.state_sts == dnb_pkg::RDI_L1) saw_l1_sts = 1'b1;
      if (env.pc.tx_mode == dnb_pkg::TXM_OFF) saw_off = 1'b1;
      c++;
    end
    exp.push_back(dnb_pkg::LT_ACTIVE);
    env.rpt.check(
        env.csr.ltsm_state == dnb_pkg::LT_ACTIVE, $sformatf(
        "refused L1: DUT in %s after %0d cycles, expected ACTIVE", env.csr.ltsm_state.name(), c));
    // The registered outputs follow the state by one cycle: watched from the L1 entry on.
    repeat (10) begin
      @(posedge env.pif.lclk);
      if (env.rdi.state_sts == dnb_pkg::RDI_L1) saw_l1_sts = 1'b1;
      if (env.pc.tx_mode == dnb_pkg::TXM_OFF) saw_off = 1'b1;
    end
    env.rpt.check(!saw_l1_sts, "refused L1: the DUT reported RDI_L1");
    env.rpt.check(!saw_off, "refused L1: the DUT turned the mainband off");
    env.rpt.check(env.rdi.state_sts == dnb_pkg::RDI_ACTIVE, $sformatf(
                  "state_sts %s after the refused L1", env.rdi.state_sts.name()));
    env.partner.pm_accept = 1'b1;
    ask_l1();
    exp.push_back(dnb_pkg::LT_L1);
    c = 0;
    while (env.rdi.state_sts != dnb_pkg::RDI_L1 && c < XCHG_MAX) begin
      @(posedge env.pif.lclk);
      c++;
    end
    env.rpt.check(
        env.rdi.state_sts == dnb_pkg::RDI_L1 && env.pc.tx_mode == dnb_pkg::TXM_OFF, $sformatf(
        "accepted L1: state_sts %s, tx_mode %s", env.rdi.state_sts.name(), env.pc.tx_mode.name()));
    env.check_trace(exp);
  endtask
endclass
