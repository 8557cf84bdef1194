// dnb_e2e_mixed_test: writes, reads and stream packets in both directions with valid gaps
// and ready backpressure on every port (part of dnb_env_pkg).
class dnb_e2e_mixed_test #(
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
    traffic(n_bursts, "mixed");
  endtask
endclass
