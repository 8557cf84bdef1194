// dnb_e2e_spares_reset_test: the spare lanes after a training from RESET that follows an
// aligned link, without a reset of the die's own link domain (part of dnb_env_pkg). On a
// clean channel with the register reset values:
//  - both dies train from a reset of both; no lane failed (LANE_FAIL of every module, both
//    dies, through APB);
//  - on the quiet link the link goes down and trains again from RESET by +via=:
//    axi_reset (default): die B's AXI domain alone is reset (arst_ni, 100 link cycles; both
//    LTSMs go from ACTIVE to RESET, integration section, resets); partner_reset: die B alone
//    is reset (all four resets), die A survives; l2: CMD.PM_L2 on die A, then CMD.PM_EXIT on
//    both dies (a new bring-up from RESET on both);
//  - after the new training no lane is failed on either die (link training section, lane
//    masks: a working spare is not failed), and both dies are at full width (STATUS);
//  - under random traffic both ways one data lane per direction sticks at ones (module 0,
//    lane STUCK_AB from A to B, lane STUCK_BA from B to A): the retrain the CRC errors cause
//    repairs each on a spare at full width (two failed lanes in the union, at most SPARES per
//    module), STATUS.HALF_WIDTH stays 0 on both dies, die B's LANE_FAIL shows STUCK_AB only
//    and die A's STUCK_BA only (every other module none), and the scoreboard finds nothing
//    lost, duplicated or reordered; fresh traffic passes after it.
// Every wait is bounded; a link that goes to TRAINERROR instead fails the test.
class dnb_e2e_spares_reset_test #(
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
  localparam int unsigned STUCK_AB = 3;  // data lane of module 0 stuck, channel A to B
  localparam int unsigned STUCK_BA = 12;  // data lane of module 0 stuck, channel B to A
  localparam int unsigned RESET_CYCLES = 100;  // die B's AXI domain or die B held in reset
  // Bound of each drain of the test's traffic: a drain that stops fails here.
  localparam int unsigned DRAIN_CYCLES = 100000;

  string via;
  bit trainerror;  // some LTSM reached TRAINERROR after the stuck lanes

  function new();
    super.new();
    if (!$value$plusargs("via=%s", via)) via = "axi_reset";
  endfunction

  // LANE_FAIL of every module of both dies against the expected masks (module 0 of die B:
  // want_b, of die A: want_a; every other module none).
  task check_lane_fail(bit [127:0] want_a, bit [127:0] want_b, string what);
    bit [127:0] mask;
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned m = 0; m < num_modules; m++) begin
        bit [127:0] want = (m != 0) ? '0 : ((d == 0) ? want_a : want_b);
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

  // STATUS of both dies: ACTIVE, link up and full width.
  task check_full_width(string what);
    bit [31:0] st;
    for (int unsigned d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "LTSM_STATE", st) == dnb_pkg::LT_ACTIVE && fget(
                "STATUS", "LINK_UP", st) == 1 && fget("STATUS", "HALF_WIDTH", st) == 0, $sformatf(
                "%s: die %s STATUS 0x%08h: LTSM %0d link up %0d half width %0d, expected %0d 1 0",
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
                dnb_pkg::LT_ACTIVE
                ));
    end
  endtask

  // Waits until both LTSMs are in ACTIVE with both links up (at most max_cycles).
  task wait_active(int unsigned max_cycles, string what);
    int unsigned waited = 0;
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

  // Die B's SoC models (and the monitors of its ports) forget what they held: its AXI domain
  // was reset. The link is quiet, so nothing is outstanding.
  function void forget_b();
    env.sb[1].src_reset();
    env.mgr_drv[1].flush();
    env.src_drv[1].q.delete();
    env.flush_manager(1);
  endfunction

  // The link goes down on the quiet link and trains again from RESET, by +via.
  task retrain_from_reset();
    int unsigned waited;
    bit [31:0] st;
    case (via)
      "axi_reset": begin
        ctrl.axi_rst_n <= 2'b01;
        waited = 0;
        while (env.s_vif[1].rst_ni && waited < 1000) begin
          wait_lclk(1);
          waited++;
        end
        rpt.check(!env.s_vif[1].rst_ni, "die B's AXI port did not enter reset");
        forget_b();
        wait_lclk(RESET_CYCLES);
        ctrl.axi_rst_n <= 2'b11;
        rpt.info($sformatf("die B's AXI domain reset alone for %0d link cycles", RESET_CYCLES));
        wait_relinked("after die B's AXI domain reset", 200000);
      end
      "partner_reset": begin
        ctrl.die_rst_n <= 2'b01;
        wait_lclk(4);
        forget_b();
        wait_lclk(RESET_CYCLES);
        ctrl.die_rst_n <= 2'b11;
        rpt.info($sformatf("die B reset alone for %0d link cycles", RESET_CYCLES));
        wait_relinked("after die B's reset", 200000);
      end
      "l2": begin
        wr(0, "CMD", fval("CMD", "PM_L2", 1));
        waited = 0;
        while (!(env.probe[0].ltsm_state == dnb_pkg::LT_L2 &&
                 env.probe[1].ltsm_state == dnb_pkg::LT_L2) && waited < 100000) begin
          wait_lclk(1);
          waited++;
        end
        rpt.check(
            env.probe[0].ltsm_state == dnb_pkg::LT_L2 && env.probe[1].ltsm_state == dnb_pkg::LT_L2,
            $sformatf(
            "CMD.PM_L2: LTSMs %s / %s, expected L2",
            env.probe[0].ltsm_state.name(),
            env.probe[1].ltsm_state.name()
            ));
        wait_lclk(1000);
        for (int d = 0; d < 2; d++) wr(d, "CMD", fval("CMD", "PM_EXIT", 1));
        rpt.info("L2 entered; CMD.PM_EXIT on both dies");
        wait_links_up(200000, "after the L2 exit", waited);
      end
      default: rpt.error({"unknown +via=", via, " (axi_reset, partner_reset or l2)"});
    endcase
    wait_active(200000, {"trained again (", via, ")"});
  endtask

  virtual task body();
    bit [127:0] want_a;
    bit [127:0] want_b;
    int unsigned waited;
    set_backpressure(90, 10);
    reset_and_train();
    check_lane_fail('0, '0, "trained from a reset of both dies");
    check_full_width("trained from a reset of both dies");
    traffic(n_bursts / 4, "before the link goes down", DRAIN_CYCLES);
    wait_lclk(2000);
    retrain_from_reset();
    check_lane_fail('0, '0, {"trained again after ", via});
    check_full_width({"trained again after ", via});
    traffic(n_bursts / 4, {"after ", via}, DRAIN_CYCLES);
    // One data lane per direction sticks at ones under traffic; CRC errors, replays and their
    // escalation retrain the link, whose data pattern finds the lanes.
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(1000);
    lane_cfg[0].set_stuck(0, STUCK_AB, 1'b1);
    lane_cfg[1].set_stuck(0, STUCK_BA, 1'b1);
    rpt.info($sformatf(
             "module 0 lane %0d A to B and lane %0d B to A stuck at ones", STUCK_AB, STUCK_BA));
    trainerror = 0;
    fork
      for (int k = 0; k < 300000 && !trainerror; k++) begin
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
           env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE && waited < 100000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(waited < 100000, "the stuck lanes caused no retrain within 100,000 cycles");
    wait_lclk(100);
    wait_active(200000, "after the stuck lanes");
    if (!trainerror) begin
      check_full_width("retrained with one stuck lane per direction");
      want_a = '0;
      want_a[STUCK_BA] = 1'b1;
      want_b = '0;
      want_b[STUCK_AB] = 1'b1;
      check_lane_fail(want_a, want_b, "retrained with one stuck lane per direction");
    end
    wait_quiet(DRAIN_CYCLES, "traffic across the stuck lanes");
    if (trainerror) return;
    traffic(n_bursts / 2, "on the repaired link", DRAIN_CYCLES);
  endtask
endclass
