// Scenario "crossed": two data lanes of one module are crossed in the A-to-B wiring (RX lane a
// gets TX lane b and the other way round), with random skew on every lane, before training.
// Each of the two lanes receives the other's lane ID in MB_REPAIRMB, so die B marks both
// failed (the lane map is a shift over the good lanes and cannot uncross them); the pair has
// spares for both, so it trains to ACTIVE at full width and the highest rate with exactly the
// two lanes in the mask, and carries 2,000 random chunks each way lane-accurately. The lanes
// are drawn from the seed, never a pair that reads as reversed (a + b = PHY_LANES - 1).
class tb_pair_test_crossed #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    int unsigned m = pick_range(M - 1, 0);
    int unsigned a = pick_range(CFG.LANES - 1, 0);
    int unsigned b;
    logic [PL-1:0] exp_mask = '0;
    do begin
      b = pick_range(CFG.LANES - 1, 0);
    end while (b == a || a + b == PL - 1);
    env.rpt.info($sformatf("A to B module %0d: lanes %0d and %0d crossed", m, a, b));
    env.ch[0].cross_lanes(m, a, b);
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    train(cycles);
    $display("MEASURED phy_pair crossed_train_cycles %0d", cycles);
    env.check_no_trainerror();
    env.check_trained(CFG.MAX_RATE, 1'b0);
    exp_mask[a] = 1'b1;
    exp_mask[b] = 1'b1;
    env.check_lane_fail(1, m, exp_mask);
    env.check_lane_fail(0, m, '0);
    env.traffic(2000);
  endtask
endclass
