// Adapter hang tests at Baseband-DFE (tb_lb_hang_bench, scenarios of tb_lb_hang_test chosen by
// the test.cfg's RUNS): 256-byte flits, both dies offering every format.
module tb_adapter_hang_bbdfe;
  tb_lb_hang_bench #(
      .CFG (dnb_cfg_pkg::DNB_CFG_BBDFE),
      .NAME("bb256hang")
  ) u_bench ();
endmodule
