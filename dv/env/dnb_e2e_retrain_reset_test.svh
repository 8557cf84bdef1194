// dnb_e2e_retrain_reset_test: a reset of the partner die alone while both dies retrain, with
// every request of die A outstanding (part of dnb_env_pkg):
//  - die A's SoC makes RREADY wait for a BVALID after each AW handshake (+dep=rb, the
//    default) or BREADY wait for an RVALID after each AR handshake (+dep=br), as AXI4 allows
//    a manager (it orders nothing between the B and R channels);
//  - die A's subordinate port holds OUTSTANDING writes and OUTSTANDING reads of 4 beats, taken
//    by die B's SoC, which holds their responses (+soc_hold): with +dep=rb all reads first,
//    then the writes (the last AW handshake comes after every AR, so RREADY waits; the
//    tracker's drain scans, which rest on the first tag with requests, rest on reads), with
//    +dep=br all writes first (BREADY waits; the scans rest on writes), so that a drain that
//    served one channel before the other would wait for good;
//  - die B asks for a retrain (CMD.RETRAIN); once its LTSM is in the substate +at_state=N
//    (default 8, MT_SPEEDIDLE) die B alone is reset for +reset_cycles=N link cycles (default
//    1,550) and its SoC forgets what it held;
//  - die A, still in its retrain with link_up high, sees the partner restart its training and
//    takes the link down; every request outstanding at die A gets exactly one response,
//    SLVERR, within the check's bound (the reference model checks it), INT_STATUS.AXI_LINKLOSS
//    and LINK_DOWN are set on die A, the links train again and random traffic flows.
class dnb_e2e_retrain_reset_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_drop_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  localparam int unsigned TRAIN_TMO = 20000;  // test-length training timeout
  localparam int unsigned SLVERR_MAX = 100000;  // cycles for every SLVERR after the reset

  // Die A's SoC issues n requests of one kind (write or read, 4 beats each, IDs 0 .. ids-1
  // in turn) and waits until die A's port has taken all of them and die B's SoC holds them.
  task fill_kind(bit write, int unsigned n, int unsigned max_cycles = 50000);
    int unsigned waited = 0;
    int unsigned ids = outstanding;
    int unsigned held_wr;
    int unsigned held_rd;
    int unsigned held_wr0;
    int unsigned held_rd0;
    if (ids > 8) ids = 8;
    env.sub_drv[1].accept = 1;
    env.sub_drv[1].hold_until = '1;
    held_at_b(held_wr0, held_rd0);
    for (int unsigned i = 0; i < n; i++) begin
      env.mgr_drv[0].send(env.seq[0].make(
                          write,
                          MAX_ID_BITS'(i % ids),
                          MAX_ADDR_BITS'(i * 4096 + (write ? 0 : 2048)),
                          8'(BURST_LEN),
                          3'($clog2(
                              DW / 8
                          )),
                          BURST_INCR
                          ));
    end
    do begin
      wait_lclk(1);
      waited++;
      held_at_b(held_wr, held_rd);
    end while ((write ? held_wr - held_wr0 : held_rd - held_rd0) < n && waited < max_cycles);
    rpt.check((write ? held_wr - held_wr0 : held_rd - held_rd0) == n, $sformatf(
              "die B's SoC holds %0d of %0d %s (%0d cycles)",
              write ? held_wr - held_wr0 : held_rd - held_rd0,
              n,
              write ? "writes" : "reads",
              waited
              ));
  endtask

  virtual task body();
    bit [31:0] v;
    string dep = "rb";
    int unsigned at_state = int'(dnb_pkg::LT_MT_SPEEDIDLE);
    int unsigned reset_cycles = 1550;
    int unsigned waited = 0;
    void'($value$plusargs("dep=%s", dep));
    void'($value$plusargs("at_state=%d", at_state));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    rpt.check(dep == "rb" || dep == "br", $sformatf("unknown +dep=%s (rb or br)", dep));
    rpt.check(
        (at_state >= int'(dnb_pkg::LT_MT_SPEEDIDLE) &&
               at_state <= int'(dnb_pkg::LT_LINKINIT)) || at_state == int'(dnb_pkg::LT_RETRAIN),
        $sformatf("+at_state=%0d is not a substate of a retrain", at_state));
    set_backpressure(100, 0);
    reset_and_train();
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", TRAIN_TMO));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", TRAIN_TMO));
    traffic(n_bursts / 4, "before the retrain");
    // The response dependency of die A's SoC holds from here to the end of the test.
    env.mgr_knobs[0].r_ready_wait_b = (dep == "rb");
    env.mgr_knobs[0].b_ready_wait_r = (dep == "br");
    wr(0, "INT_STATUS", 32'hFFFF_FFFF);
    fill_kind(dep == "br", outstanding);
    fill_kind(dep != "br", outstanding);
    rpt.check(env.sb[0].model.outstanding() == 2 * outstanding, $sformatf(
              "before the retrain: %0d requests outstanding at die A, expected %0d",
              env.sb[0].model.outstanding(),
              2 * outstanding
              ));
    rpt.info($sformatf(
             "%0d %s, then %0d %s of 4 beats outstanding at die A, held at die B's SoC",
             outstanding,
             dep == "br" ? "writes" : "reads",
             outstanding,
             dep == "br" ? "reads" : "writes"
             ));
    wr(1, "CMD", fval("CMD", "RETRAIN", 1));
    while (int'(env.probe[1].ltsm_state) != at_state && waited < 4 * TRAIN_TMO) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(int'(env.probe[1].ltsm_state) == at_state, $sformatf(
              "die B's LTSM never reached %s in its retrain (%0d cycles; LTSM %s)",
              dnb_pkg::ltsm_state_e'(at_state),
              waited,
              env.probe[1].ltsm_state.name()
              ));
    check_at_drop(outstanding, "retrain reset");
    rpt.info($sformatf(
             "die B reset alone for %0d cycles in its retrain, LTSM %s (die A: LTSM %s, LSM %s)",
             reset_cycles,
             env.probe[1].ltsm_state.name(),
             env.probe[0].ltsm_state.name(),
             env.probe[0].lsm_state.name()
             ));
    env.sb[0].model.link_lost = 1;
    ctrl.die_rst_n <= 2'b01;
    wait_lclk(4);
    env.flush_manager(1);
    fork
      check_all_slverr(outstanding, "retrain reset", SLVERR_MAX);
      begin
        wait_lclk(reset_cycles);
        ctrl.die_rst_n <= 2'b11;
        env.sub_drv[1].accept = 1;
        env.sub_drv[1].hold_until = 0;
        rpt.info("die B out of reset");
      end
    join
    rd(0, "INT_STATUS", v);
    rpt.check(fget("INT_STATUS", "AXI_LINKLOSS", v) != 0 && fget("INT_STATUS", "LINK_DOWN", v) != 0,
              $sformatf("retrain reset: die A's INT_STATUS 0x%08h", v));
    wait_relinked("after the retrain reset");
    env.sb[0].model.link_lost = 0;
    traffic(n_bursts / 2, "after the retrain reset");
  endtask
endclass
