// Adapter hang tests at RF-control (tb_lb_hang_bench, scenarios of tb_lb_hang_test chosen by
// the test.cfg's RUNS): 68-byte flits at the highest rate, both dies offering every format
// (256-byte flits are not supported at RF-control).
module tb_adapter_hang_rfctl;
  tb_lb_hang_bench #(
      .CFG (dnb_cfg_pkg::DNB_CFG_RFCTL),
      .NAME("rf68hang")
  ) u_bench ();
endmodule
