// dnb_e2e_irq_train_fail_test: the TRAIN_FAIL interrupt at the top (part of dnb_env_pkg):
// with every lane of module 0 of channel A to B stuck at zeros from reset, no usable lane is
// left, and die B's LTSM must end the training in TRAINERROR with ERR_TRAIN_FAIL (errors
// section); both dies then stop training (CTRL.LINK_EN low), the INT_STATUS bit, irq, and its
// W1C clear are checked, and ERR_FIRST of die B holds TRAIN_FAIL or, if the partner's
// TRAINERROR message came first, any valid code. Then the lanes are released, both dies are
// reset and train, and random traffic flows.
class dnb_e2e_irq_train_fail_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_irq_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  virtual task body();
    bit [31:0] v;
    set_backpressure(80, 20);
    hold_reset();
    for (int p = 0; p < phy_lanes; p++) lane_cfg[0].set_stuck(0, p, 1'b0);
    ctrl.rst_n <= 1'b1;
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wait_int(1, "TRAIN_FAIL", 200000);
    stop_training();
    rd(1, "INT_STATUS", v);
    rpt.info($sformatf("stuck lanes: die B INT_STATUS 0x%08h", v));
    irq_check(1, "TRAIN_FAIL", "stuck lanes");
    rd(1, "ERR_FIRST", v);
    rpt.check(fget("ERR_FIRST", "VALID", v) == 1, $sformatf(
              "stuck lanes: die B ERR_FIRST 0x%08h not valid", v));
    rpt.info($sformatf("stuck lanes: die B ERR_FIRST 0x%08h", v));
    lane_cfg[0].clear_faults();
    reset_and_train();
    traffic(n_bursts / 2, "after the stuck lanes");
  endtask
endclass
