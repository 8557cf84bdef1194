// dnb_e2e_lanes_test: stuck and crossed lanes in training (part of dnb_env_pkg). Before
// training, channel A to B gets data lane 2 of module 0 stuck at ones, and channel B to A
// gets data lanes 1 and 5 of module 0 crossed (each carries the other's lane ID). The links
// must train, repaired with spares: die B's LANE_FAIL shows lane 2 (and nothing else), die A's
// shows lanes 1 and 5; random traffic with backpressure is delivered intact.
class dnb_e2e_lanes_test #(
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
  virtual task body();
    bit [127:0] mask;
    bit [127:0] want;
    lane_cfg[0].set_stuck(0, 2, 1'b1);
    lane_cfg[1].cross_lanes(0, 1, 5);
    set_backpressure(70, 25);
    reset_and_train();
    lane_fail_mask(1, 0, mask);
    want = '0;
    want[2] = 1'b1;
    rpt.check(mask == want, $sformatf("die B LANE_FAIL 0x%0h, expected lane 2 only", mask));
    lane_fail_mask(0, 0, mask);
    want = '0;
    want[1] = 1'b1;
    want[5] = 1'b1;
    rpt.check(mask == want, $sformatf("die A LANE_FAIL 0x%0h, expected lanes 1 and 5", mask));
    traffic(n_bursts, "with repaired lanes");
  endtask
endclass
