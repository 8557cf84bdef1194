// dnb_credit_counter_chk: assertions for dnb_credit_counter, bound from dnb_common_bind.
//
// Checks: take_i never above the count; the count within [0, POOL]; the update
//   count - take + give neither goes below zero nor above POOL; the count follows the update
//   (or returns to POOL after clear_i); full_o matches the count.
// Latency and handshakes: none; input-only module.
module dnb_credit_counter_chk #(
    parameter int unsigned POOL        = 8,
    parameter int unsigned COUNT_BITS  = $clog2(POOL + 1),
    parameter int unsigned TAKE_BITS   = 1,
    parameter int unsigned RETURN_BITS = COUNT_BITS
) (
    // Ports of the checked counter
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic [  TAKE_BITS-1:0] take_i,
    input logic [RETURN_BITS-1:0] give_i,
    input logic [ COUNT_BITS-1:0] avail_o,
    input logic                   full_o
);

  // The update in wide signed arithmetic, so that an overflow or underflow is visible.
  longint next_count;

  assign next_count = clear_i ? longint'(POOL) :
                      longint'(avail_o) - longint'(take_i) + longint'(give_i);

  a_take_within_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i |-> (longint'(take_i) <= longint'(avail_o)))
  else $error("dnb_credit_counter: take_i %0d above the count %0d", take_i, avail_o);

  a_count_in_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) longint'(avail_o) <= longint'(POOL))
  else $error("dnb_credit_counter: count %0d above POOL %0d", avail_o, POOL);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_count >= 0)
  else $error("dnb_credit_counter: count would go below zero");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_count <= longint'(POOL))
  else $error("dnb_credit_counter: count would go above POOL (give_i %0d)", give_i);

  a_count_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (longint'(avail_o) == $past(
      next_count
  )))
  else $error("dnb_credit_counter: count does not follow count - take + give");

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    full_o == (longint'(avail_o) == longint'(POOL)))
  else $error("dnb_credit_counter: full_o does not match the count");

endmodule
