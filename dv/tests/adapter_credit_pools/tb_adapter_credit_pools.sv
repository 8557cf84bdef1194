// Adapter loopback test of a pair whose dies have different receive pools (tb_lb_bench): both
// dies at RF-control, die 0 with the configuration's CREDIT_SLOTS (128), die 1 with 32. Each
// die advertises its pools in the parameter exchange and the partner's credit counters start
// from them (formats section, credits; adapter section, link state manager). Each die first
// runs out of the credits of its partner's pool (tb_lb_test, pools phase). One build for the
// runs of the test.cfg:
//  rf68  68-byte flits: random traffic, RDI corruption and retrains;
//  rfraw Raw format: random traffic.
module tb_adapter_credit_pools;
  tb_lb_bench #(
      .CFG  (dnb_cfg_pkg::DNB_CFG_RFCTL),
      .POOL1(32),
      .NAME ("rf68pools")
  ) u_bench ();
endmodule
