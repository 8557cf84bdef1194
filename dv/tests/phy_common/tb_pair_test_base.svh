// Base of the PHY pair scenarios: holds the environment; a scenario overrides run(), which
// configures the device models and control fields, calls env.start() and checks. The test
// module picks the scenario by name (+test=NAME) and calls run() then env.finish().
virtual class tb_pair_test_base #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned M = CFG.NUM_MODULES;
  localparam int unsigned PL = dnb_cfg_pkg::phy_lanes(CFG);
  // Largest lane skew used, in words: below half the deskew FIFO.
  localparam int unsigned MAX_SKEW = CFG.DESKEW_DEPTH / 2 - 1;
  // Training time allowed from reset to ACTIVE (the substate timeout is 20,000 cycles).
  localparam int unsigned TRAIN_MAX = 60000;
  // The specification's target for a retrain that repairs a lane (performance targets, with
  // the test-length timers): back in ACTIVE within 4,000 cycles.
  localparam int unsigned RETRAIN_TARGET = 4000;

  tb_phy_pair_env #(CFG) env;
  // Scenario choices (fault lane, module, direction) come from the +seed plusarg through a
  // hash, so that each seed of a run picks its own case (the simulator's thread generator
  // gave the same small draws for different seeds).
  int unsigned           seed;
  int unsigned           draws;

  function new(tb_phy_pair_env#(CFG) e);
    env = e;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    draws = 0;
  endfunction

  // A value in min_v .. max_v (argument order of $urandom_range), from the seed and the
  // number of earlier draws (a 32-bit integer hash of both).
  function int unsigned pick_range(int unsigned max_v, int unsigned min_v = 0);
    logic [31:0] h = seed * 32'h9E37_79B9 ^ (draws + 1) * 32'h85EB_CA6B;
    draws++;
    h = h ^ (h >> 16);
    h = h * 32'h7FEB_352D;
    h = h ^ (h >> 15);
    h = h * 32'h846C_A68B;
    h = h ^ (h >> 16);
    if (max_v <= min_v) return min_v;
    return min_v + (h % (max_v - min_v + 1));
  endfunction

  pure virtual task run();

  // Train with the current settings and check both dies reach ACTIVE; returns the cycles.
  task train(output int unsigned cycles);
    env.start();
    env.wait_active(TRAIN_MAX, cycles);
  endtask
endclass
