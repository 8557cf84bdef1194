// dnb_e2e_half_retrain_test: a retrain to half width under traffic, with no spare left to
// repair (part of dnb_env_pkg). Before training the spare lanes of every module are stuck at
// +spare_val (default 0) in both channels, so MB_REPAIRMB fails them and the link trains at
// full width on the data lanes (LANE_FAIL: the spares on both dies, STATUS full width). Under
// random traffic both ways one data lane of module 0 per direction sticks at ones (+stuck_ab,
// default 3, A to B; +stuck_ba, default 12, B to A). The CRC errors, replays and their
// escalation retrain the link; its data pattern finds the lanes, and the union of both
// directions' masks holds more than SPARES failed lanes in module 0, so MT_REPAIR chooses
// half width (link training section, lane masks). Checked: both dies return to ACTIVE with
// the links up within RETRAIN_CYCLES, STATUS.HALF_WIDTH is 1 on both, die B's LANE_FAIL shows
// the spares and stuck_ab, die A's the spares and stuck_ba, the traffic queued before the
// fault drains within DRAIN_CYCLES (the scoreboard finds nothing lost, duplicated or
// reordered: the CRC format replays every unacknowledged flit across the retrain, adapter
// section) and fresh traffic drains on the half-width link within DRAIN_CYCLES. A link that
// goes to TRAINERROR fails the test. Every wait is bounded.
class dnb_e2e_half_retrain_test #(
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
  // Bound of the retrain, from the fault to both dies in ACTIVE with the links up.
  localparam int unsigned RETRAIN_CYCLES = 200000;
  // Bound of each drain of the test's traffic: a drain that stops fails here.
  localparam int unsigned DRAIN_CYCLES = 100000;

  int unsigned stuck_ab;
  int unsigned stuck_ba;
  bit spare_val;
  bit trainerror;  // some LTSM reached TRAINERROR after the stuck lanes

  function new();
    int v;
    super.new();
    if (!$value$plusargs("stuck_ab=%d", stuck_ab)) stuck_ab = 3;
    if (!$value$plusargs("stuck_ba=%d", stuck_ba)) stuck_ba = 12;
    if (!$value$plusargs("spare_val=%d", v)) v = 0;
    spare_val = (v != 0);
  endfunction

  // The spare lanes of a module as a lane mask.
  function bit [127:0] spare_mask();
    bit [127:0] m = '0;
    for (int unsigned k = lanes; k < phy_lanes; k++) m[k] = 1'b1;
    return m;
  endfunction

  // LANE_FAIL of every module of both dies against the expected masks of module 0 (every
  // other module: its spares).
  task check_lane_fail(bit [127:0] want_a, bit [127:0] want_b, string what);
    bit [127:0] mask;
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned m = 0; m < num_modules; m++) begin
        bit [127:0] want = (m != 0) ? spare_mask() : ((d == 0) ? want_a : want_b);
        lane_fail_mask(d, m, mask);
        rpt.check(mask == want, $sformatf(
                  "%s: die %s module %0d LANE_FAIL 0x%0h, expected 0x%0h",
                  what,
                  (d == 0) ? "A" : "B",
                  m,
                  mask,
                  want
                  ));
      end
    end
  endtask

  // STATUS of both dies: ACTIVE, link up, and the expected width.
  task check_width(bit half, string what);
    bit [31:0] st;
    for (int unsigned d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "LTSM_STATE", st) == 32'(dnb_pkg::LT_ACTIVE) && fget(
                "STATUS", "LINK_UP", st) == 1 && fget("STATUS", "HALF_WIDTH", st) == 32'(half),
                $sformatf(
                "%s: die %s STATUS 0x%08h: LTSM %0d link up %0d half width %0d, expected %0d 1 %0d",
                what,
                (d == 0) ? "A" : "B",
                st,
                fget(
                    "STATUS", "LTSM_STATE", st
                ),
                fget(
                    "STATUS", "LINK_UP", st
                ),
                fget(
                    "STATUS", "HALF_WIDTH", st
                ),
                dnb_pkg::LT_ACTIVE,
                half
                ));
    end
  endtask

  // One line per die of the flit-level state a hang report needs: flits sent and received
  // since time 0, the retry buffer's unacknowledged flits, replays started and naks taken.
  function void flit_dump(string what);
    for (int d = 0; d < 2; d++) begin
      rpt.info($sformatf(
               {
                 "%s: die %s flits tx %0d (data %0d ctrl %0d) rx good %0d bad %0d; retry ",
                 "used %0d; replays sent %0d naks rx %0d; LSM %s rate %0d half %0b"
               },
               what,
               d == 0 ? "A" : "B",
               env.probe[d].flit_tx,
               env.probe[d].flit_tx_data,
               env.probe[d].flit_tx_ctrl,
               env.probe[d].flit_rx,
               env.probe[d].flit_rx_bad,
               env.probe[d].retry_used,
               env.probe[d].mon_replays,
               env.probe[d].mon_naks_rx,
               env.probe[d].lsm_state.name(),
               env.probe[d].rate,
               env.probe[d].half_width
               ));
    end
  endfunction

  // Waits until both LTSMs are in ACTIVE with both links up (at most max_cycles).
  task wait_active(int unsigned max_cycles, string what, output int unsigned waited);
    waited = 0;
    while (!(links_up() && env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
             env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE) && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(
        links_up() && env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
              env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE,
        $sformatf(
        "%s: LTSMs %s / %s, links up %0b / %0b after %0d cycles, expected ACTIVE",
        what,
        env.probe[0].ltsm_state.name(),
        env.probe[1].ltsm_state.name(),
        env.probe[0].link_up,
        env.probe[1].link_up,
        waited
        ));
  endtask

  // Waits until traffic drained (at most max_cycles); a drain that runs out prints the flit
  // state twice, 1,000 cycles apart, so the log shows which counters still move.
  task drain(int unsigned max_cycles, string what);
    int unsigned waited = 0;
    while (!env.quiet() && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.quiet(), $sformatf(
              "%s: traffic not drained after %0d cycles (%s; %s)",
              what,
              max_cycles,
              env.sb[0].summary(),
              env.sb[1].summary()
              ));
    if (!env.quiet()) begin
      env.dump();
      flit_dump({what, ", drain ran out"});
      wait_lclk(1000);
      flit_dump({what, ", 1,000 cycles later"});
    end else begin
      rpt.info($sformatf("%s: drained in %0d cycles", what, waited));
    end
  endtask

  virtual task body();
    bit [127:0] want_a;
    bit [127:0] want_b;
    int unsigned waited;
    rpt.check(
        stuck_ab < lanes && stuck_ba < lanes, $sformatf(
        "+stuck_ab=%0d +stuck_ba=%0d: not data lanes (0 .. %0d)", stuck_ab, stuck_ba, lanes - 1));
    // Every spare of both channels fails before the training.
    for (int unsigned c = 0; c < 2; c++) begin
      for (int unsigned m = 0; m < num_modules; m++) begin
        for (int unsigned k = lanes; k < phy_lanes; k++) lane_cfg[c].set_stuck(m, k, spare_val);
      end
    end
    rpt.info($sformatf("every spare lane of both channels stuck at %0b", spare_val));
    set_backpressure(90, 10);
    reset_and_train();
    check_lane_fail(spare_mask(), spare_mask(), "trained with every spare failed");
    check_width(0, "trained with every spare failed");
    traffic(n_bursts / 4, "full width, no spare", DRAIN_CYCLES);
    // One data lane per direction sticks at ones under traffic; CRC errors, replays and their
    // escalation retrain the link, whose data pattern finds the lanes.
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(1000);
    lane_cfg[0].set_stuck(0, stuck_ab, 1'b1);
    lane_cfg[1].set_stuck(0, stuck_ba, 1'b1);
    rpt.info($sformatf(
             "module 0 lane %0d A to B and lane %0d B to A stuck at ones", stuck_ab, stuck_ba));
    trainerror = 0;
    fork
      for (int k = 0; k < RETRAIN_CYCLES + 3 * DRAIN_CYCLES && !trainerror; k++) begin
        @(posedge ctrl.clk_i);
        for (int d = 0; d < 2; d++) begin
          if (env.probe[d].ltsm_state == dnb_pkg::LT_TRAINERROR && !trainerror) begin
            rpt.error($sformatf("stuck lanes: die %0d went to TRAINERROR", d));
            // The link goes down: what is outstanding is answered with SLVERR.
            env.sb[0].model.link_lost = 1;
            env.sb[1].model.link_lost = 1;
            trainerror = 1;
          end
        end
      end
    join_none
    waited = 0;
    while (env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
           env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE && waited < RETRAIN_CYCLES) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(waited < RETRAIN_CYCLES, $sformatf(
              "the stuck lanes caused no retrain within %0d cycles", RETRAIN_CYCLES));
    wait_lclk(100);
    wait_active(RETRAIN_CYCLES, "after the stuck lanes", waited);
    rpt.info($sformatf("both dies ACTIVE again %0d cycles after the retrain began", waited + 100));
    flit_dump("back in ACTIVE");
    if (!trainerror) begin
      check_width(1, "retrained with one stuck lane per direction and no spare");
      want_a = spare_mask();
      want_a[stuck_ba] = 1'b1;
      want_b = spare_mask();
      want_b[stuck_ab] = 1'b1;
      check_lane_fail(want_a, want_b, "retrained with one stuck lane per direction");
    end
    drain(DRAIN_CYCLES, "traffic across the retrain to half width");
    if (trainerror) return;
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts / 2, n_bursts / 2, n_bursts / 8);
    drain(DRAIN_CYCLES, "fresh traffic at half width");
  endtask
endclass
