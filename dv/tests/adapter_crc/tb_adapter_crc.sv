// Test of the CRC unit (dnb_crc_gen, dnb_crc_check) at both shipped configurations: Baseband-DFE
// (256-byte datapath: 256-byte, 68-byte and Raw formats) and RF-control (68-byte datapath:
// 68-byte and Raw formats), run in parallel (see tb_crc_bench). Prints TEST PASSED only if every
// check of both configurations passed.
module tb_adapter_crc;
  logic [1:0] done;

  tb_crc_bench #(
      .CFG (dnb_cfg_pkg::DNB_CFG_BBDFE),
      .NAME("bbdfe")
  ) u_bbdfe (
      .done_o(done[0])
  );

  tb_crc_bench #(
      .CFG (dnb_cfg_pkg::DNB_CFG_RFCTL),
      .NAME("rfctl")
  ) u_rfctl (
      .done_o(done[1])
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO adapter_crc seed=%0d", seed);
    wait (&done);
    dnb_dv_pkg::dnb_dv_report::final_report("adapter_crc");
    $finish;
  end
endmodule
