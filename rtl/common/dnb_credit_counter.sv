// dnb_credit_counter: credit pool counter.
//
// Function: counts the credits held, starting from POOL at reset and after clear_i. Each
//   cycle the count becomes count - take_i + give_i (any amount used and any amount returned
//   in the same cycle). avail_o is the count; full_o is a registered flag of count == POOL.
// Latency: avail_o and full_o show a take, give or clear on the next cycle.
// Handshakes: take_i never exceeds avail_o; give_i never returns more than were taken. The
//   counter does not saturate, so a violation is not hidden: the checker asserts that the
//   count stays within [0, POOL] and that neither side of the update overflows. clear_i wins
//   over take_i and give_i in its cycle.
// Reset: synchronous; count POOL, full_o high.
module dnb_credit_counter #(
    parameter int unsigned POOL        = 8,
    parameter int unsigned COUNT_BITS  = $clog2(POOL + 1),
    parameter int unsigned TAKE_BITS   = 1,
    parameter int unsigned RETURN_BITS = COUNT_BITS
) (
    // Clock and reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Return the count to POOL (the partner's buffers are empty again)
    input  logic                   clear_i,
    // Credits used this cycle (may be 0)
    input  logic [  TAKE_BITS-1:0] take_i,
    // Credits returned this cycle (may be 0)
    input  logic [RETURN_BITS-1:0] give_i,
    // Credits held, all held
    output logic [ COUNT_BITS-1:0] avail_o,
    output logic                   full_o
);

  if (POOL < 1) begin : g_chk_pool
    $error("dnb_credit_counter: POOL must be at least 1");
  end
  if (COUNT_BITS < $clog2(POOL + 1)) begin : g_chk_count_bits
    $error("dnb_credit_counter: COUNT_BITS must be at least $clog2(POOL+1)");
  end
  if (TAKE_BITS < 1 || TAKE_BITS > COUNT_BITS) begin : g_chk_take_bits
    $error("dnb_credit_counter: TAKE_BITS must be within 1..COUNT_BITS");
  end
  if (RETURN_BITS < 1) begin : g_chk_return_bits
    $error("dnb_credit_counter: RETURN_BITS must be at least 1");
  end

  // Wide enough for count + give without wrapping, whichever operand is wider.
  localparam int unsigned SumBits = ((COUNT_BITS > RETURN_BITS) ? COUNT_BITS : RETURN_BITS) + 1;
  localparam logic [COUNT_BITS-1:0] PoolCount = COUNT_BITS'(POOL);

  logic [        COUNT_BITS-1:0] count_q;
  logic [           SumBits-1:0] count_sum;
  logic [SumBits-COUNT_BITS-1:0] count_sum_unused;
  logic [        COUNT_BITS-1:0] count_next;
  logic                          full_q;

  assign count_sum = SumBits'(count_q) + SumBits'(give_i) - SumBits'(take_i);
  // Within the asserted range the upper bits are zero.
  assign {count_sum_unused, count_next} = count_sum;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      count_q <= PoolCount;
      full_q  <= 1'b1;
    end else begin
      count_q <= count_next;
      full_q  <= (count_next == PoolCount);
    end
  end

  assign avail_o = count_q;
  assign full_o  = full_q;

endmodule
