// Adapter loopback test at RF-control (tb_lb_bench), where the format applies to Raw and
// 68-byte flits only (a 68-byte flit spans 4.25 RDI chunks of 16 bytes); one build for three
// runs chosen by the test.cfg's RUNS:
//  rf68      both dies offer every format (the 256-byte one is not supported, so 68-byte
//            flits), trained one rate below the highest: the PHY takes a chunk every second
//            cycle; random traffic, RDI corruption and retrains;
//  rf68full  die 0 offers Raw and 68-byte, at the highest rate (a chunk every cycle); random
//            traffic and RDI corruption;
//  rfraw     both dies offer Raw only (68-byte layout, no CRC or retry); random traffic.
module tb_adapter_loopback_rfctl;
  tb_lb_bench #(
      .CFG (dnb_cfg_pkg::DNB_CFG_RFCTL),
      .NAME("rf68")
  ) u_bench ();
endmodule
