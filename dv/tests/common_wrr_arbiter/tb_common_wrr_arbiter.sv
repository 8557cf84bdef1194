// Test of dnb_wrr_arbiter in four configurations run in parallel (see tb_wrr_arbiter_bench).
module tb_common_wrr_arbiter;
  logic [3:0] done;

  tb_wrr_arbiter_bench #(
      .N          (2),
      .WEIGHT_BITS(1)
  ) u_n2 (
      .done_o(done[0])
  );

  tb_wrr_arbiter_bench #(
      .N          (4),
      .WEIGHT_BITS(2)
  ) u_n4 (
      .done_o(done[1])
  );

  tb_wrr_arbiter_bench #(
      .N          (5),
      .WEIGHT_BITS(3)
  ) u_n5 (
      .done_o(done[2])
  );

  tb_wrr_arbiter_bench #(
      .N          (8),
      .WEIGHT_BITS(2)
  ) u_n8 (
      .done_o(done[3])
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO common_wrr_arbiter seed=%0d", seed);
    wait (&done);
    dnb_dv_pkg::dnb_dv_report::final_report("common_wrr_arbiter");
    $finish;
  end
endmodule
