// dnb_tech_sync_chk: assertions for dnb_tech_sync, bound from dnb_tech_bind.
//
// Checks: q_o equals d_i as sampled STAGES cycles earlier, once STAGES cycles have passed
//   without reset, wherever d_i was the same in the sample after that one (an asynchronous d_i
//   that changes in the same time step as the clock edge may be taken by the first flop one
//   cycle early, which is within the specified latency); q_o is RESET_VALUE after a reset.
// Latency and handshakes: none; input-only module.
module dnb_tech_sync_chk #(
    parameter int unsigned STAGES      = 2,
    parameter bit          RESET_VALUE = 1'b0
) (
    // Signals of the checked synchronizer
    input logic clk_i,
    input logic rst_ni,
    input logic d_i,
    input logic q_o
);

  // Cycles since reset (or since the start, for a chain whose reset is tied off), saturating
  // at STAGES: only then is the chain full of sampled inputs.
  int unsigned cycles_q;

  initial begin
    cycles_q = 0;
  end

  // A plain always block: the counter is also written by the initial block above.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_q <= 0;
    end else if (cycles_q < STAGES) begin
      cycles_q <= cycles_q + 1;
    end
  end

  a_delay :
  assert property (@(posedge clk_i) rst_ni && (cycles_q >= STAGES) && ($past(
      d_i, STAGES
  ) == $past(
      d_i, STAGES - 1
  )) |-> (q_o == $past(
      d_i, STAGES
  )))
  else $error("dnb_tech_sync: q_o is not d_i delayed by STAGES cycles");

  a_reset_value :
  assert property (@(posedge clk_i) !rst_ni |=> (q_o == RESET_VALUE))
  else $error("dnb_tech_sync: q_o is not RESET_VALUE after reset");

endmodule
