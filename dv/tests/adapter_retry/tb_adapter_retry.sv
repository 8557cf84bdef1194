// Test of the retry engine (dnb_retry_tx, dnb_crc_check, dnb_retry_rx) at both shipped
// configurations, run in parallel (see tb_retry_bench): Baseband-DFE in the 256-byte, 68-byte
// and Raw formats, RF-control in the 68-byte and Raw formats. Prints TEST PASSED only if every
// check of both configurations passed.
module tb_adapter_retry;
  logic [1:0] done;

  tb_retry_bench #(
      .CFG (dnb_cfg_pkg::DNB_CFG_BBDFE),
      .NAME("bbdfe")
  ) u_bbdfe (
      .done_o(done[0])
  );

  tb_retry_bench #(
      .CFG (dnb_cfg_pkg::DNB_CFG_RFCTL),
      .NAME("rfctl")
  ) u_rfctl (
      .done_o(done[1])
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO adapter_retry seed=%0d", seed);
    wait (&done);
    dnb_dv_pkg::dnb_dv_report::final_report("adapter_retry");
    $finish;
  end
endmodule
