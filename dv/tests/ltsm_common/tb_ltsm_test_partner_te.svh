// Scenario "partner_te": an unexpected message. On entering MB_REVERSAL the partner sends
// TRAINERROR (info = MB_REVERSAL) instead of its request. The DUT must act on it in any state
// (it may still be in MB_REPAIRVAL):
// enter TRAINERROR within a few cycles (no substate timeout), report RDI_LINKERROR, go to RESET
// after train_timeout cycles and train again (SBINIT, LINK_EN being set).
class tb_ltsm_test_partner_te #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned c;
    int unsigned tmo = env.pif.ctrl[0].train_timeout;
    env.partner.te_state = dnb_pkg::LT_MB_REVERSAL;
    env.err_allowed[dnb_pkg::ERR_TRAIN_FAIL] = 1'b1;
    env.start();
    // The partner may enter MB_REVERSAL (and send TRAINERROR) while the DUT is still in
    // MB_REPAIRVAL: the message is acted on in every state.
    c = 0;
    while (env.partner.st != dnb_pkg::LT_TRAINERROR && c < TRAIN_MAX) begin
      @(posedge env.pif.lclk);
      c++;
    end
    env.wait_state(dnb_pkg::LT_TRAINERROR, 1000, c);
    $display("MEASURED ltsm partner_trainerror_cycles %0d", c);
    repeat (3) @(posedge env.pif.lclk);
    env.rpt.check(env.rdi.state_sts == dnb_pkg::RDI_LINKERROR, $sformatf(
                  "state_sts %s in TRAINERROR", env.rdi.state_sts.name()));
    env.rpt.check(env.mon.err_count[dnb_pkg::ERR_TRAIN_TIMEOUT] == 0,
                  "TRAINERROR by timeout instead of the partner's message");
    env.wait_state(dnb_pkg::LT_RESET, 2 * tmo, c);
    env.rpt.check(c + 3 + 4 >= tmo && c + 3 <= tmo + 4, $sformatf(
                  "RESET %0d cycles after TRAINERROR, expected %0d", c + 3, tmo));
    env.wait_state(dnb_pkg::LT_SBINIT, 100, c);
  endtask
endclass
