// Scenario "lanefail": reversal detect, then a lane failing right after it. The DUT's receiver
// finds module 0 reversed (rev_detect) and the partner reports the DUT's transmitter reversed
// in its MB_REVERSAL response; in MB_REPAIRMB the DUT's receiver finds lane 4 failed and the
// partner's receiver lane 1. The DUT must report lane 4 in its MB_REPAIRMB response, set
// reverse for module 0 from the partner's response, and train to ACTIVE at full width (a spare
// replaces the lane).
class tb_ltsm_test_lanefail #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    state_e exp[$];
    env.phy.rev_val[0] = 1'b1;
    env.partner.rev_found[0] = 1'b1;
    env.phy.repairmb_mask[0][4] = 1'b1;
    env.partner.dut_rx_repairmb = env.phy.repairmb_mask;
    env.partner.repairmb_mask[0][1] = 1'b1;
    seq_to_linkspeed(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE, 1'b0);
    env.rpt.check(env.partner.dut_rev_found[0] == 1'b1,
                  "DUT MB_REVERSAL response does not report module 0 reversed");
    env.rpt.check(env.csr.ltsm_reversed[0] == 1'b1, "status does not show module 0 reversed");
  endtask
endclass
