// Test of dnb_credit_counter in four configurations run in parallel (see
// tb_credit_counter_bench): a pool of one, a pool that fills its count width, a count wider
// than needed with multi-credit takes, and take and return widths that can carry more than
// the pool.
module tb_common_credit_counter;
  logic [3:0] done;

  tb_credit_counter_bench #(
      .POOL       (1),
      .COUNT_BITS (1),
      .RETURN_BITS(1)
  ) u_pool1 (
      .done_o(done[0])
  );

  tb_credit_counter_bench #(
      .POOL       (15),
      .COUNT_BITS (4),
      .RETURN_BITS(2)
  ) u_pool15 (
      .done_o(done[1])
  );

  tb_credit_counter_bench #(
      .POOL       (64),
      .COUNT_BITS (8),
      .TAKE_BITS  (3),
      .RETURN_BITS(4)
  ) u_pool64 (
      .done_o(done[2])
  );

  tb_credit_counter_bench #(
      .POOL       (5),
      .COUNT_BITS (3),
      .TAKE_BITS  (2),
      .RETURN_BITS(3)
  ) u_pool5 (
      .done_o(done[3])
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO common_credit_counter seed=%0d", seed);
    wait (&done);
    dnb_dv_pkg::dnb_dv_report::final_report("common_credit_counter");
    $finish;
  end
endmodule
