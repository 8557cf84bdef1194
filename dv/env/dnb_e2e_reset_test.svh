// dnb_e2e_reset_test: mixed traffic, a reset of both dies under traffic, training again and
// mixed traffic after it (part of dnb_env_pkg).
class dnb_e2e_reset_test #(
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
    set_backpressure(70, 25);
    reset_and_train();
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(1500);
    rpt.info("reset under traffic");
    reset_and_train();
    traffic(n_bursts, "after the reset");
  endtask
endclass
