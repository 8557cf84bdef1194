// dnb_e2e_irq_test: interrupts and first-error capture at the top, each raised by injecting
// its error through the device models (part of dnb_env_pkg). For each event: the INT_STATUS
// bit is set on the die that detects it, irq rises when the bit is enabled in INT_ENABLE,
// writing zero leaves the bit, writing one clears it and irq falls. Injected here: LINK_UP
// (training), CRC (bit errors A to B), SB_PACKET (a corrupted sideband packet A to B), its
// remote access's SB_TIMEOUT and RR_DONE on die A, PARAM_MISMATCH (no common flit format, die
// A), TRAIN_FAIL (every lane of channel A to B stuck, die B). ERR_FIRST on die B holds the
// first error (CRC, with the LTSM and LSM states of ACTIVE) while a later one (SB_PACKET)
// comes, and after ERR_CLR captures the next one. LINK_DOWN, AXI_LINKLOSS and TRAIN_TIMEOUT
// are raised in dnb_e2e_cut_test, REPLAY_ESC in dnb_e2e_dead_lane_test; SEQ, SB_STALE, PROTO
// and PM_NAK have no injection through the device models and are not raised at the top.
class dnb_e2e_irq_test #(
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
  // Waits for INT_STATUS.f on die d, checks irq with the bit enabled, W1C, irq low after.
  task irq_check(int unsigned d, string f, string what);
    bit [31:0] v;
    int unsigned waited = 0;
    bit [31:0] bit_v = fval("INT_STATUS", f, 1);
    do begin
      rd(d, "INT_STATUS", v);
      waited++;
    end while ((v & bit_v) == 0 && waited < 2000);
    rpt.check((v & bit_v) != 0, $sformatf(
              "%s: die %0d INT_STATUS.%s not set (0x%08h)", what, d, f, v));
    wr(d, "INT_ENABLE", bit_v);
    wait_lclk(20);
    rpt.check(env.probe[d].irq == 1'b1, $sformatf("%s: die %0d irq low with %s enabled", what, d, f
              ));
    wr(d, "INT_STATUS", 32'h0);
    rd(d, "INT_STATUS", v);
    rpt.check((v & bit_v) != 0, $sformatf("%s: INT_STATUS.%s cleared by writing zero", what, f));
    wr(d, "INT_STATUS", bit_v);
    rd(d, "INT_STATUS", v);
    rpt.check((v & bit_v) == 0, $sformatf("%s: INT_STATUS.%s not cleared by writing one", what, f));
    wait_lclk(20);
    rpt.check(env.probe[d].irq == 1'b0, $sformatf(
              "%s: die %0d irq still high after the clear", what, d));
    wr(d, "INT_ENABLE", 32'h0);
  endtask

  // Polls INT_STATUS of die d until field f is set (at most max_cycles link cycles).
  task wait_int(int unsigned d, string f, int unsigned max_cycles);
    bit [31:0] v;
    longint unsigned t0 = lcyc;
    do begin
      rd(d, "INT_STATUS", v);
    end while (fget(
        "INT_STATUS", f, v
    ) == 0 && lcyc - t0 < max_cycles);
    rpt.check(fget("INT_STATUS", f, v) != 0, $sformatf(
              "die %0d: INT_STATUS.%s not set within %0d cycles", d, f, max_cycles));
  endtask

  // Both dies stop training (CTRL.LINK_EN low) and settle in RESET.
  task stop_training();
    bit [31:0] c;
    for (int d = 0; d < 2; d++) begin
      rd(d, "CTRL", c);
      wr(d, "CTRL", c & ~fval("CTRL", "LINK_EN", 1));
    end
    wait_lclk(30000);
  endtask

  virtual task body();
    bit [31:0] v;
    bit err;
    set_backpressure(80, 20);
    reset_and_train();
    irq_check(0, "LINK_UP", "training");
    irq_check(1, "LINK_UP", "training");
    wr(1, "INT_STATUS", 32'hFFFF_FFFF);
    wr(1, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 0, $sformatf("ERR_FIRST 0x%08h after ERR_CLR", v));
    // CRC errors on die B.
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, 0);
    wait_lclk(300);
    for (int m = 0; m < num_modules; m++) lane_cfg[0].set_errors(1.0e-3, m);
    wait_lclk(200);
    lane_cfg[0].clear_faults();
    irq_check(1, "CRC", "bit errors");
    // A corrupted sideband packet to die B: SB_PACKET on B; the remote read it carried times
    // out on A.
    wr(0, "SB_TMO", fval("SB_TMO", "SB_TIMEOUT", 2000));
    wr(0, "INT_STATUS", 32'hFFFF_FFFF);
    sb_cfg[0].corrupt_packets = 1;
    sb_cfg[0].corrupt_bit = 3;
    remote(0, 0, 16'(reg_offset("ID")), 32'h0, v, err, 2000);
    rpt.check(err, "the remote read in a corrupted packet did not fail");
    irq_check(1, "SB_PACKET", "corrupted sideband packet");
    irq_check(0, "SB_TIMEOUT", "remote access timeout");
    irq_check(0, "RR_DONE", "remote access done");
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 1 && fget("ERR_FIRST", "CODE", v
              ) == dnb_pkg::ERR_CRC && fget("ERR_FIRST", "LTSM_STATE", v
              ) == dnb_pkg::LT_ACTIVE && fget("ERR_FIRST", "LSM_STATE", v) == dnb_pkg::LS_ACTIVE,
              $sformatf(
              "ERR_FIRST 0x%08h: expected the CRC error in ACTIVE, held over the later error", v));
    wr(1, "ERR_CLR", fval("ERR_CLR", "CLEAR", 1));
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 0, $sformatf("ERR_FIRST 0x%08h after ERR_CLR", v));
    sb_cfg[0].corrupt_packets = 1;
    remote(0, 0, 16'(reg_offset("ID")), 32'h0, v, err, 2000);
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 1 && fget("ERR_FIRST", "CODE", v
              ) == dnb_pkg::ERR_SB_PACKET, $sformatf(
              "ERR_FIRST 0x%08h: expected SB_PACKET after the clear", v));
    wait_quiet(400000, "traffic during the interrupt checks");
    // No common flit format: Raw only on die A, 68-byte only on die B. Each training attempt
    // fails again, so once the event is seen both dies stop training (LINK_EN low) before the
    // interrupt is checked.
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    ctrl.rst_n <= 1'b1;
    wr(0, "CTRL", fval("CTRL", "LINK_EN", 1) | fval("CTRL", "RATE_CAP", 3) | fval(
       "CTRL", "FMT_MASK", 1));
    wr(1, "CTRL", fval("CTRL", "LINK_EN", 1) | fval("CTRL", "RATE_CAP", 3) | fval(
       "CTRL", "FMT_MASK", 2));
    wait_int(0, "PARAM_MISMATCH", 100000);
    stop_training();
    irq_check(0, "PARAM_MISMATCH", "no common format");
    // Too many stuck lanes to train (every lane of module 0, A to B).
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    for (int p = 0; p < phy_lanes; p++) lane_cfg[0].set_stuck(0, p, 1'b0);
    ctrl.rst_n <= 1'b1;
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wait_int(1, "TRAIN_FAIL", 200000);
    stop_training();
    irq_check(1, "TRAIN_FAIL", "stuck lanes");
    lane_cfg[0].clear_faults();
    reset_and_train();
    traffic(n_bursts / 2, "after the interrupt checks");
  endtask
endclass
