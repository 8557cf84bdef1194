// Test of dnb_async_fifo between unrelated clocks (see tb_async_fifo_bench), run in parallel:
// 500 MHz against 100 MHz in both directions, nearly equal periods, DEPTH 4, 8 and 16 and
// SYNC_STAGES 2 and 3, and two configurations whose read-side reset synchronizer is longer; the
// full-rate check of the slower side runs at DEPTH 16.
module tb_common_async_fifo;
  logic [6:0] done;

  tb_async_fifo_bench #(
      .DEPTH        (4),
      .WR_HALF_PS   (1000),
      .RD_HALF_PS   (5000),
      .RD_OFFSET_PS (1236),
      .RD_RST_STAGES(4)
  ) u_d4_fast_slow (
      .done_o(done[0])
  );

  tb_async_fifo_bench #(
      .DEPTH       (8),
      .WR_HALF_PS  (5000),
      .RD_HALF_PS  (1000),
      .RD_OFFSET_PS(612)
  ) u_d8_slow_fast (
      .done_o(done[1])
  );

  tb_async_fifo_bench #(
      .DEPTH       (16),
      .WR_HALF_PS  (1000),
      .RD_HALF_PS  (5000),
      .RD_OFFSET_PS(2902),
      .CHECK_RATE  (1'b1)
  ) u_d16_fast_slow (
      .done_o(done[2])
  );

  tb_async_fifo_bench #(
      .DEPTH       (16),
      .WR_HALF_PS  (5000),
      .RD_HALF_PS  (1000),
      .RD_OFFSET_PS(418),
      .CHECK_RATE  (1'b1)
  ) u_d16_slow_fast (
      .done_o(done[3])
  );

  tb_async_fifo_bench #(
      .DEPTH        (4),
      .WR_HALF_PS   (1000),
      .RD_HALF_PS   (1036),
      .RD_OFFSET_PS (250),
      .RD_RST_STAGES(4)
  ) u_d4_near (
      .done_o(done[4])
  );

  tb_async_fifo_bench #(
      .DEPTH       (8),
      .SYNC_STAGES (3),
      .WR_HALF_PS  (1036),
      .RD_HALF_PS  (1000),
      .RD_OFFSET_PS(82)
  ) u_d8_s3_near (
      .done_o(done[5])
  );

  tb_async_fifo_bench #(
      .DEPTH       (16),
      .WR_HALF_PS  (1000),
      .RD_HALF_PS  (1012),
      .RD_OFFSET_PS(500),
      .CHECK_RATE  (1'b1)
  ) u_d16_near (
      .done_o(done[6])
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO common_async_fifo seed=%0d", seed);
    wait (&done);
    dnb_dv_pkg::dnb_dv_report::final_report("common_async_fifo");
    $finish;
  end
endmodule
