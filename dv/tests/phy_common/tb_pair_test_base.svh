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

  function new(tb_phy_pair_env#(CFG) e);
    env = e;
  endfunction

  pure virtual task run();

  // Train with the current settings and check both dies reach ACTIVE; returns the cycles.
  task train(output int unsigned cycles);
    env.start();
    env.wait_active(TRAIN_MAX, cycles);
  endtask
endclass
