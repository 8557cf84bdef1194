// Adapter loopback test at Baseband-DFE (tb_lb_bench), one build for three runs chosen by the
// test.cfg's RUNS:
//  bb256  both dies offer every format: 256-byte flits; bring-up over the sideband, FDI-to-FDI
//         latency and throughput measurements (one flit per cycle with no bubble while traffic
//         waits), random traffic, RDI corruption and retrains;
//  bb68   die 1 offers Raw and 68-byte only: 68-byte flits, several per 256-byte RDI chunk
//         with PDS; random traffic, RDI corruption and retrains;
//  bbraw  both dies offer Raw only (256-byte layout, no CRC or retry); random traffic.
module tb_adapter_loopback_bbdfe;
  tb_lb_bench #(
      .CFG (dnb_cfg_pkg::DNB_CFG_BBDFE),
      .NAME("bb256")
  ) u_bench ();
endmodule
