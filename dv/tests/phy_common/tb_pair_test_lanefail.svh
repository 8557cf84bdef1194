// Scenario "lanefail": reversed wiring and a lane failing during training right after reversal
// detect. The A-to-B direction of module 0 is wired reversed (RX lane PHY_LANES-1-p gets TX
// lane p); when die B enters MB_REPAIRMB (right after MB_REVERSAL), RX link lane 3 of module 0
// sticks at zero (+stuck_val=1: at all ones). Expected from the link training section: B
// reports the reversal in its MB_REVERSAL response, A reverses its transmitter for module 0,
// B's MB_REPAIRMB finds lane 3 failed, A maps around it with a spare, and the pair trains to
// ACTIVE at full width and carries random data lane-accurately both ways. The B-to-A direction
// has skew only.
class tb_pair_test_lanefail #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  localparam int unsigned LANE = 3;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    logic [PL-1:0] exp_mask = '0;
    int unsigned val = 0;
    void'($value$plusargs("stuck_val=%d", val));
    env.ch[0].reversed[0] = 1'b1;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    fork
      begin
        wait (env.csr[1].ltsm_state == dnb_pkg::LT_MB_REPAIRMB);
        env.ch[0].set_stuck(0, LANE, val != 0);
        env.rpt.info($sformatf(
                     "die B in MB_REPAIRMB: A-to-B link lane 3 of module 0 stuck at %s",
                     val != 0 ? "ones" : "zero"
                     ));
      end
    join_none
    train(cycles);
    $display("MEASURED phy_pair lanefail_train_cycles %0d", cycles);
    env.check_trained(CFG.MAX_RATE, 1'b0);
    env.rpt.check(env.csr[0].ltsm_reversed[0] == 1'b1,
                  "die A does not report module 0 reversed (its transmitter must reverse)");
    exp_mask[LANE] = 1'b1;
    env.check_lane_fail(1, 0, exp_mask);
    env.check_lane_fail(0, 0, '0);
    env.traffic(2000);
  endtask
endclass
