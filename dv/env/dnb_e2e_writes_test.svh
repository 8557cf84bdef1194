// dnb_e2e_writes_test: random AXI writes in both directions (INCR, WRAP, narrow, sparse
// strobes), no backpressure (part of dnb_env_pkg).
class dnb_e2e_writes_test #(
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
    set_backpressure(100, 0);
    reset_and_train();
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, 0, 0);
    wait_quiet(100000, "writes");
  endtask
endclass
