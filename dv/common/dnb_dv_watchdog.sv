// Cycle watchdog for the self-checking tests.
// Counts rising edges of clk_i; when MAX_CYCLES edges pass before done_i is high, the test fails
// with "TEST FAILED" and $fatal. done_i is sampled on every edge.
module dnb_dv_watchdog #(
    parameter int unsigned MAX_CYCLES = 100000,
    parameter string       NAME       = "test"
) (
    input logic clk_i,  // clock whose cycles are counted
    input logic done_i  // the test has finished; stops the watchdog
);
  int unsigned cycles;

  initial cycles = 0;

  always @(posedge clk_i) begin
    if (!done_i) begin
      cycles <= cycles + 1;
      if (cycles + 1 >= MAX_CYCLES) begin
        dnb_dv_pkg::dnb_dv_report::abort(NAME, $sformatf("watchdog: %0d cycles", MAX_CYCLES));
      end
    end
  end
endmodule
