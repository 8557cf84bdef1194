// Scenario "latency": RDI-to-RDI latency on a repaired link. With no skew, link lane k of one
// module of the A-to-B direction (k drawn from the seed below LANES, so the lane map is not the
// identity) is stuck at zero from the start; training maps it out with a spare. The B-to-A
// direction has no fault (identity map). 2,000 random chunks each way are checked and each
// chunk's latency is measured, from the cycle of the transmit handshake (tx_valid && tx_ready)
// to the cycle it is on rx_data with rx_valid. The performance section's latency budget gives
// the logical PHY and the 6-cycle channel 9 of the 14 FDI-to-FDI cycles (RDI chunk in cycle 3,
// PHY RX register in cycle 12), and the lane map's latency does not depend on repair: every
// chunk must take exactly 9 cycles in both directions. Prints
// 'MEASURED phy_pair rdi_to_rdi_cycles_repaired <min> <max>' and the same for the identity
// direction; the adapter's 5 cycles of the budget are outside this bench (the top-level
// perf scenario measures FDI to FDI).
class tb_pair_test_latency #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  // PHY TX register (1), channel (6), deskew FIFO read (1), PHY RX register (1).
  localparam int unsigned BUDGET = 9;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    int unsigned m = pick_range(M - 1, 0);
    int unsigned lane = pick_range(CFG.LANES - 1, 0);
    logic [PL-1:0] exp_mask = '0;
    env.rpt.info($sformatf("A to B module %0d: link lane %0d stuck at zero", m, lane));
    env.ch[0].set_stuck(m, lane, 1'b0);
    train(cycles);
    env.check_no_trainerror();
    env.check_trained(CFG.MAX_RATE, 1'b0);
    exp_mask[lane] = 1'b1;
    env.check_lane_fail(1, m, exp_mask);
    env.check_lane_fail(0, m, '0);
    env.sb[0].clear_latency();
    env.sb[1].clear_latency();
    env.traffic(2000);
    $display("MEASURED phy_pair rdi_to_rdi_cycles_repaired %0d %0d (budget %0d)",
             env.sb[0].lat_min, env.sb[0].lat_max, BUDGET);
    $display("MEASURED phy_pair rdi_to_rdi_cycles_identity %0d %0d (budget %0d)",
             env.sb[1].lat_min, env.sb[1].lat_max, BUDGET);
    for (int d = 0; d < 2; d++) begin
      env.rpt.check(env.sb[d].lat_n > 0, $sformatf("direction %0d: no latency measured", d));
      env.rpt.check(env.sb[d].lat_min == BUDGET && env.sb[d].lat_max == BUDGET, $sformatf(
                    "%s direction: RDI-to-RDI latency %0d..%0d cycles, budget %0d",
                    d == 0 ? "repaired (A to B)" : "identity (B to A)",
                    env.sb[d].lat_min,
                    env.sb[d].lat_max,
                    BUDGET
                    ));
    end
  endtask
endclass
