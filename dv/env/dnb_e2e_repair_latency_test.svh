// dnb_e2e_repair_latency_test: FDI-to-FDI latency of a stream beat on a repaired link (part of
// dnb_env_pkg), against the performance section's target 3: 14 link cycles at Baseband-DFE over
// the 6-cycle channel (stated for Baseband-DFE only: at RF-control the latency is measured and
// compared with the unrepaired one, not with 14). Test-length timers of target 5
// (TRAIN_TIMEOUT 20,000, RELOCK_TIME 64, PATTERN_WORDS 64) on both dies.
//  - On the link as trained, no lane repaired: 20 single stream beats from die A to die B on
//    an idle link, each beat's latency from the FDI handshake of its data item at die A to
//    the cycle its last slot is on die B's rx_slot.
//  - Data lane 5 of module 0 of channel A to B sticks at ones and die A's CMD.RETRAIN
//    retrains the link: the retrain must repair the lane with a spare (die B's LANE_FAIL
//    shows lane 5 and only it; both dies at full width and the rate they had) and return to
//    ACTIVE within target 5's 4,000 cycles.
//  - Random traffic both ways over the repaired link, checked end to end; then the 20 beats
//    again: every beat measured, no CRC error during the beats, the largest latency within
//    the target, the smallest equal to the unrepaired smallest (a beat that meets a periodic
//    credit CTRL flit waits a flit longer). Figures are printed as MEASURED lines.
class dnb_e2e_repair_latency_test #(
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
  localparam int unsigned BEATS = 20;
  localparam int unsigned FDI_TARGET = 14;  // performance section, target 3
  localparam int unsigned RETRAIN_TARGET = 4000;  // performance section, target 5
  localparam int unsigned BAD_LANE = 5;

  // BEATS single stream beats from die A, one every 200 cycles on an idle link, each measured
  // alone (fdi_lat_* of the base test, reset before each beat); returns the largest and the
  // smallest FDI-to-FDI latency. The first beat waits 200 cycles after the traffic too, so the
  // credit-return CTRL flits of that traffic (CTRL.CREDIT_TIMEOUT, 64 cycles) are sent before
  // it. A beat may still meet a periodic credit resend (adapter section: one CTRL flit per
  // 16 x CREDIT_TIMEOUT + 15 cycles on an idle link), which delays it by a flit; the smallest
  // latency is the path's own. Checked: every beat measured, and no CRC error on either die
  // during the beats (the channel has no bit errors: a replay would add its round trip).
  task measure(string what, output longint unsigned lat_max, output longint unsigned lat_min);
    longint unsigned crc0;
    int unsigned n = 0;
    string lats = "";
    lat_min = '1;
    wait_quiet(400000, {what, ": before the latency beats"});
    wait_lclk(200);
    lat_max = 0;
    crc0 = crc_errs;
    for (int unsigned i = 0; i < BEATS; i++) begin
      dnb_axis_beat b = new();
      b.data = {MAX_DATA_BITS / 32{$urandom}};
      b.keep = '1;
      b.last = 1'b1;
      b.dest = 8'(i % 4);
      b.user = 8'(i);
      fdi_lat_reset();
      env.src_drv[0].send(b);
      wait_lclk(200);
      if (fdi_lat_n == 1) begin
        n++;
        if (fdi_lat_max > lat_max) lat_max = fdi_lat_max;
        if (fdi_lat_max < lat_min) lat_min = fdi_lat_max;
        lats = {lats, $sformatf(" %0d", fdi_lat_max)};
      end
    end
    wait_quiet(20000, {what, ": latency beats"});
    rpt.info($sformatf("%s: FDI-to-FDI latency per beat:%s", what, lats));
    rpt.check(n == BEATS, $sformatf("%s: FDI latency measured on %0d of %0d beats", what, n, BEATS
              ));
    rpt.check(crc_errs == crc0, $sformatf(
              "%s: %0d CRC errors during the latency beats", what, crc_errs - crc0));
    if (cfg_name != "BBDFE") begin
      $display("MEASURED top_repair_%s stream_fdi_to_fdi_cycles_%s %0d (min %0d, %0d beats)",
               cfg_name, what, lat_max, lat_min, n);
      return;
    end
    $display("MEASURED top_repair stream_fdi_to_fdi_cycles_%s %0d (min %0d, %0d beats) target %0d",
             what, lat_max, lat_min, n, FDI_TARGET);
    rpt.check(lat_max <= FDI_TARGET, $sformatf(
              "%s: FDI-to-FDI latency %0d above the target %0d", what, lat_max, FDI_TARGET));
  endtask

  virtual task body();
    bit [127:0] mask;
    bit [127:0] want;
    longint unsigned lat_clean;
    longint unsigned lat_repaired;
    longint unsigned min_clean;
    longint unsigned min_repaired;
    longint unsigned t_left;
    longint unsigned crc0;
    int unsigned waited;
    bit [1:0] rate0;
    set_backpressure(100, 0);
    reset_and_train();
    for (int d = 0; d < 2; d++) begin
      wr(d, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
      wr(d, "RELOCK", fval("RELOCK", "RELOCK_TIME", 64));
      wr(d, "PATTERN", fval("PATTERN", "PATTERN_WORDS", 64));
    end
    lane_fail_mask(1, 0, mask);
    rpt.check(mask == '0, $sformatf("die B LANE_FAIL 0x%0h before the fault, expected none", mask));
    measure("unrepaired", lat_clean, min_clean);
    rate0 = env.probe[0].rate;
    lane_cfg[0].set_stuck(0, BAD_LANE, 1'b1);
    wr(0, "CMD", fval("CMD", "RETRAIN", 1));
    rpt.info($sformatf("lane %0d of channel A to B stuck at ones; die A: CMD.RETRAIN", BAD_LANE));
    waited = 0;
    while (env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE && waited < 100000) begin
      wait_lclk(1);
      waited++;
    end
    t_left = lcyc;
    rpt.check(env.probe[0].ltsm_state != dnb_pkg::LT_ACTIVE,
              "CMD.RETRAIN: die A never left ACTIVE");
    waited = 0;
    while (!(env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
             env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE) && waited < 200000) begin
      wait_lclk(1);
      waited++;
    end
    $display("MEASURED top_repair%s retrain_to_active_cycles %0d target %0d",
             (cfg_name == "BBDFE") ? "" : {"_", cfg_name}, lcyc - t_left, RETRAIN_TARGET);
    rpt.check(
        links_up() && env.probe[0].ltsm_state == dnb_pkg::LT_ACTIVE &&
              env.probe[1].ltsm_state == dnb_pkg::LT_ACTIVE,
        $sformatf("the repairing retrain did not return to ACTIVE within %0d cycles", waited));
    rpt.check(
        lcyc - t_left <= RETRAIN_TARGET, $sformatf(
        "the repairing retrain took %0d cycles, above the target %0d", lcyc - t_left, RETRAIN_TARGET
        ));
    // A repair, not a degrade: full width and the same rate on both dies.
    rpt.check(
        !env.probe[0].half_width && !env.probe[1].half_width && env.probe[0].rate == rate0 &&
        env.probe[1].rate == rate0,
        $sformatf(
        "the retrain degraded the link (half width %0b / %0b, rate %0d / %0d, %0d before)",
        env.probe[0].half_width,
        env.probe[1].half_width,
        env.probe[0].rate,
        env.probe[1].rate,
        rate0
        ));
    lane_fail_mask(1, 0, mask);
    want = '0;
    want[BAD_LANE] = 1'b1;
    rpt.check(mask == want, $sformatf(
              "die B LANE_FAIL 0x%0h, expected lane %0d only", mask, BAD_LANE));
    // Random traffic both ways over the repaired link first: the first DATA flit after a
    // retrain may meet the late die's receiver out of step and cost one nak round trip
    // (adapter section, retry engine: asymmetric exit from a retrain), which is not the
    // latency of the repaired link.
    crc0 = crc_errs;
    traffic(n_bursts, "on the repaired link");
    rpt.info($sformatf(
             "%0d CRC errors from the repairing retrain to the end of the traffic", crc_errs - crc0
             ));
    measure("repaired", lat_repaired, min_repaired);
    // The repair must not change the path: the smallest latency (a beat that met no CTRL
    // flit) is the same before and after; the largest stays within the target (Baseband-DFE,
    // in measure()).
    rpt.check(min_repaired == min_clean, $sformatf(
              "FDI-to-FDI latency %0d on the repaired link, %0d before the repair (smallest)",
              min_repaired,
              min_clean
              ));
  endtask
endclass
