// Test of dnb_sync_fifo: depths 1, 2, 3 and 8 of 16-bit words, 18 of 72-bit words and 64 of
// 80-bit words, each with FALL_THROUGH 0 and 1, run in parallel against a queue model (see
// tb_sync_fifo_bench). The 18 x 72 and 64 x 80 FIFOs are where the storage rule picks macros,
// so they run the RAM storage with its read-ahead stage and direct register (18: a depth that
// is not a power of two). Prints TEST PASSED only if every check of
// every configuration passed.
module tb_common_sync_fifo;
  localparam int unsigned NUM_CFG = 12;
  localparam int unsigned DEPTHS[6] = '{1, 2, 3, 8, 18, 64};
  localparam int unsigned WIDTHS[6] = '{16, 16, 16, 16, 72, 80};

  logic [NUM_CFG-1:0] done;

  for (genvar d = 0; d < 6; d++) begin : g_depth
    for (genvar ft = 0; ft < 2; ft++) begin : g_ft
      tb_sync_fifo_bench #(
          .WIDTH       (WIDTHS[d]),
          .DEPTH       (DEPTHS[d]),
          .FALL_THROUGH(ft)
      ) u_bench (
          .done_o(done[2*d+ft])
      );
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO common_sync_fifo seed=%0d", seed);
    wait (&done);
    dnb_dv_pkg::dnb_dv_report::final_report("common_sync_fifo");
    $finish;
  end
endmodule
