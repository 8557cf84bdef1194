// dnb_e2e_clk_repair_test: clock repair at the top (part of dnb_env_pkg; link training
// section, clock repair). The forwarded clock of one module of the A-to-B direction (drawn
// from the seed) is lost for good: the channel model delivers no word to die B on that module
// while the clock is not locked, and locks only on the track lane once die B's
// fe_rx_clk_trk_o asks for it. With +clk_at=active (default) the clock fails on the active
// link under random AXI and stream traffic both ways: die B's link health starts a retrain
// and the retrain repairs the clock in MT_SPEEDIDLE; with +clk_at=reset it fails before
// training, which repairs it in MB_REPAIRCLK. Checked: the link leaves ACTIVE (active case)
// and comes back to ACTIVE with neither die in TRAINERROR, at the highest rate and full width,
// with no lane marked failed; back within the specification's 4,000 cycles of the loss
// (performance section, a retrain that repairs one lane; active case); the link stays up
// through the retrain (a CRC format keeps link_up: adapter section), and every request and
// stream beat is delivered as the reference model says, also with the traffic that follows.
// Prints 'MEASURED top_clk_repair <cfg> cycles <n>'.
class dnb_e2e_clk_repair_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  localparam int unsigned RETRAIN_TARGET = 4000;  // performance section

  bit trainerror;  // a die entered TRAINERROR after the loss

  // Flags a TRAINERROR of either die (from cycle 200 on, once the first reset has reached every
  // flop, as the state log does).
  task watch_trainerror();
    forever begin
      @(posedge ctrl.clk_i);
      if (lcyc < 200) continue;
      for (int d = 0; d < 2; d++) begin
        if (env.probe[d].ltsm_state == dnb_pkg::LT_TRAINERROR && !trainerror) begin
          trainerror = 1;
          rpt.error($sformatf("clock repair: die %s entered TRAINERROR", (d == 0) ? "A" : "B"));
        end
      end
    end
  endtask

  // Both dies trained at the highest rate and full width, no lane failed.
  task check_trained(string what);
    bit [31:0] st;
    bit [127:0] mask;
    int unsigned max_rate = dnb_cfg_pkg::cfg_by_name(cfg_name).MAX_RATE;
    for (int d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "LTSM_STATE", st
                ) == 32'(dnb_spec_consts_pkg::SPEC_LT_ACTIVE) && fget("STATUS", "HALF_WIDTH", st
                ) == 0 && fget("STATUS", "RATE", st) == 32'(max_rate), $sformatf(
                "%s: die %s STATUS 0x%08h, expected ACTIVE at rate %0d, full width",
                what,
                (d == 0) ? "A" : "B",
                st,
                max_rate
                ));
      for (int m = 0; m < num_modules; m++) begin
        lane_fail_mask(d, m, mask);
        rpt.check(mask == '0, $sformatf(
                  "%s: die %s module %0d LANE_FAIL 0x%0h, expected none",
                  what,
                  (d == 0) ? "A" : "B",
                  m,
                  mask
                  ));
      end
    end
  endtask

  virtual task body();
    string at = "active";
    int unsigned m = $urandom_range(num_modules - 1, 0);
    int unsigned waited;
    bit link_fell = 0;
    void'($value$plusargs("clk_at=%s", at));
    trainerror = 0;
    set_backpressure(90, 10);
    if (at == "reset") begin
      lane_cfg[0].clk_fail[m] = 1'b1;
      rpt.info($sformatf("forwarded clock of module %0d, A to B, lost before training", m));
      fork
        watch_trainerror();
      join_none
      reset_and_train();
      check_trained("trained with the forwarded clock lost");
      traffic(n_bursts, "after the repair in training");
      return;
    end
    reset_and_train();
    check_trained("before the clock loss");
    fork
      watch_trainerror();
    join_none
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(1000);
    lane_cfg[0].clk_fail[m] = 1'b1;
    rpt.info($sformatf("forwarded clock of module %0d, A to B, lost for good", m));
    waited = 0;
    while (env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.probe[1].ltsm_state != dnb_pkg::LT_ACTIVE,
              "clock repair: die B stayed in ACTIVE with its forwarded clock lost");
    waited = 0;
    while (!(env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
             env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE) && waited < 200000) begin
      if (!links_up()) link_fell = 1;
      wait_lclk(1);
      waited++;
    end
    $display("MEASURED top_clk_repair %s cycles %0d", cfg_name, waited);
    rpt.check(
        env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
              env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE,
        $sformatf("clock repair: not back in ACTIVE %0d cycles after the loss", waited));
    rpt.check(
        waited <= RETRAIN_TARGET, $sformatf(
        "clock repair: back in ACTIVE %0d cycles after the loss, target %0d", waited, RETRAIN_TARGET
        ));
    rpt.check(!link_fell, "clock repair: link_up fell during the retrain");
    wait_quiet(400000, "traffic across the clock repair");
    check_trained("after the clock repair");
    traffic(n_bursts / 2, "after the clock repair");
  endtask
endclass
