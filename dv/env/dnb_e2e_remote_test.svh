// dnb_e2e_remote_test: remote register access at the top (part of dnb_env_pkg). Each die
// reads and writes the partner's registers over the sideband, as the driver does it
// (dnb_e2e_test::remote), and checks the values against the register description (the
// constant registers ID, CAP0 and CAP1 read their reset values from the IP-XACT description;
// a register written remotely reads the value written) and against the partner's own APB
// view:
//  - during training (the training messages share the sideband), from both dies at once;
//  - on the active link under random traffic, with a retrain requested in the middle (its
//    training and link-management messages share the sideband);
//  - a write to the partner's CMD is refused (error bit) and has no effect; an unmapped
//    remote offset gives the error bit;
//  - RR_CMD while busy is refused with PSLVERR and RR_STATUS.CMD_ERR, and the access that was
//    running still returns its own result;
//  - with the partner's sideband receive stalled the access times out after SB_TMO cycles
//    (DONE, ERR, INT_STATUS.SB_TIMEOUT); the late completion is dropped and the next access
//    returns its own data.
class dnb_e2e_remote_test #(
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
  bit [31:0] id_value;

  // Remote read of the partner's constant register r (ID, CAP0, CAP1), compared with its reset
  // value in the register description and with the partner's APB view.
  task remote_read_check(int unsigned d, string r, string what);
    bit [31:0] v;
    bit [31:0] local_v;
    bit [31:0] want;
    bit err;
    want = map.by_name(r).reset_value();
    remote(d, 0, 16'(reg_offset(r)), 32'h0, v, err);
    rd(1 - d, r, local_v);
    rpt.check(!err && v == want && local_v == want, $sformatf(
              "%s: die %0d remote read of %s: error %0b, 0x%08h, partner reads 0x%08h, %s",
              what,
              d,
              r,
              err,
              v,
              local_v,
              $sformatf(
                  "description's reset value 0x%08h", want
              )
              ));
  endtask

  // Remote write of a random value to the partner's RELOCK and EQ, read back both ways.
  task remote_write_check(int unsigned d, string what);
    bit [31:0] v;
    bit [31:0] back;
    bit [31:0] local_v;
    bit err;
    string regs[2] = '{"RELOCK", "EQ"};
    foreach (regs[i]) begin
      bit [31:0] m = map.by_name(regs[i]).mask("rw");
      v = $urandom & m;
      remote(d, 1, 16'(reg_offset(regs[i])), v, back, err);
      rpt.check(!err, $sformatf("%s: die %0d remote write of %s failed", what, d, regs[i]));
      rd(1 - d, regs[i], local_v);
      rpt.check((local_v & m) == v, $sformatf(
                "%s: die %0d wrote 0x%08h to the partner's %s, which reads 0x%08h",
                what,
                d,
                v,
                regs[i],
                local_v
                ));
      remote(d, 0, 16'(reg_offset(regs[i])), 32'h0, back, err);
      rpt.check(!err && (back & m) == v, $sformatf(
                "%s: die %0d remote read back of %s: 0x%08h", what, d, regs[i], back));
    end
  endtask

  virtual task body();
    bit [31:0] v;
    bit [31:0] st;
    bit [31:0] cnt0;
    bit [31:0] cnt1;
    bit err;
    bit slverr;
    int unsigned waited;
    int unsigned n_training;
    id_value = map.by_name("ID").reset_value();
    set_backpressure(70, 25);
    // During training: once both sidebands are up (past SBINIT), both dies access the other
    // until the links are up.
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    ctrl.rst_n <= 1'b1;
    waited = 0;
    while (!(env.probe[0].ltsm_state > dnb_pkg::LT_SBINIT &&
             env.probe[1].ltsm_state > dnb_pkg::LT_SBINIT) && waited < 200000) begin
      wait_lclk(1);
      waited++;
    end
    n_training = 0;
    while (!links_up() && n_training < 40) begin
      fork
        remote_read_check(0, "CAP0", "training");
        remote_read_check(1, "ID", "training");
      join
      n_training++;
    end
    rpt.info($sformatf("%0d remote read pairs while training", n_training));
    rpt.check(n_training > 0, "no remote access while training (links came up first)");
    wait_links_up(400000, "after reset", waited);
    // Active link with traffic; a retrain in the middle.
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    for (int i = 0; i < 4; i++) begin
      if (i == 2) wr(0, "CMD", fval("CMD", "RETRAIN", 1));
      fork
        remote_write_check(0, "active");
        remote_read_check(1, "CAP1", "active");
      join
      fork
        remote_read_check(0, "ID", "active");
        remote_write_check(1, "active");
      join
    end
    // The partner's CMD is not remotely writable; an unmapped offset is an error.
    rd(1, "CNT_RETRAIN", cnt0);
    remote(0, 1, 16'(reg_offset("CMD")), fval("CMD", "RETRAIN", 1), v, err);
    rpt.check(err, "remote write to the partner's CMD without the error bit");
    wait_lclk(2000);
    rd(1, "CNT_RETRAIN", cnt1);
    rpt.check(cnt1 == cnt0, "a refused remote CMD write retrained the partner");
    remote(0, 0, 16'h100, 32'h0, v, err);
    rpt.check(err, "remote read of unmapped offset 0x100 without the error bit");
    // RR_CMD while busy.
    wr(0, "RR_ADDR", 32'(reg_offset("ID")));
    wr(0, "RR_CMD", fval("RR_CMD", "READ", 1));
    env.apb[0].access(1'b1, reg_offset("RR_CMD"), fval("RR_CMD", "READ", 1), 4'hF, v, slverr);
    rd(0, "RR_STATUS", st);
    rpt.check(slverr && fget("RR_STATUS", "CMD_ERR", st) != 0, $sformatf(
              "RR_CMD while busy: PSLVERR %0b, RR_STATUS 0x%0h", slverr, st));
    waited = 0;
    do begin
      rd(0, "RR_STATUS", st);
      waited++;
    end while (!(fget(
        "RR_STATUS", "BUSY", st
    ) == 0 && fget(
        "RR_STATUS", "DONE", st
    ) != 0) && waited < 400);
    rd(0, "RR_RDATA", v);
    rpt.check(fget("RR_STATUS", "ERR", st) == 0 && v == id_value, $sformatf(
              "the access running at the refused RR_CMD: RR_STATUS 0x%0h, data 0x%08h", st, v));
    remote_read_check(0, "ID", "after a refused RR_CMD");
    rd(0, "RR_STATUS", st);
    rpt.check(fget("RR_STATUS", "CMD_ERR", st) == 0, "RR_STATUS.CMD_ERR not cleared");
    // Timeout: die B's sideband receive stalls.
    wr(0, "INT_STATUS", 32'hFFFF_FFFF);
    sb_cfg[0].stall = 1;
    remote(0, 0, 16'(reg_offset("ID")), 32'h0, v, err, 2000);
    rd(0, "INT_STATUS", st);
    rpt.check(err, "remote read with the partner's sideband stalled did not fail");
    rpt.check(fget("INT_STATUS", "SB_TIMEOUT", st) != 0 && fget("INT_STATUS", "RR_DONE", st) != 0,
              $sformatf("INT_STATUS 0x%08h after a remote access timeout", st));
    sb_cfg[0].stall = 0;
    wait_lclk(2000);
    wr(1, "LANE_SEL", 32'h5);
    remote(0, 0, 16'(reg_offset("LANE_SEL")), 32'h0, v, err);
    rpt.check(!err && v == 32'h5, $sformatf(
              "after a timeout: remote read of LANE_SEL error %0b, 0x%08h (late completion taken?)",
              err,
              v
              ));
    wait_quiet(400000, "remote access under traffic");
  endtask
endclass
