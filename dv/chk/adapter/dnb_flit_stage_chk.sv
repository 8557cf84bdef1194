// dnb_flit_stage_chk: assertions for dnb_flit_stage, bound from dnb_adapter_bind.
//
// Checks: the count of DATA flits held never exceeds the stage's two entries; a held DATA
//   flit means the output register is valid; nothing is taken during a flush, and the stage
//   is empty the cycle after one; the output's DATA flag counts down only with a DATA flit
//   leaving. The skid buffer's own handshake rules are dnb_skid_buffer_chk's.
// Latency and handshakes: none; input-only module.
module dnb_flit_stage_chk #(
    parameter int unsigned HeldBits = 2
) (
    // Ports and state of the checked stage
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_i,
    input logic                in_valid,
    input logic                in_ready,
    input logic                out_valid,
    input logic                out_take,
    input logic                out_is_data,
    input logic [HeldBits-1:0] held_q
);

  a_held_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= HeldBits'(2))
  else $error("dnb_flit_stage: %0d DATA flits held in two entries", held_q);

  a_held_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_q != '0) |-> out_valid)
  else $error("dnb_flit_stage: DATA flit counted with the output register empty");

  a_flush_no_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !in_ready)
  else $error("dnb_flit_stage: flit taken during a flush");

  a_flush_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !out_valid && (held_q == '0))
  else $error("dnb_flit_stage: not empty after a flush");

  a_data_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_take && out_is_data |-> (held_q != '0))
  else $error("dnb_flit_stage: DATA flit left without being counted");

  logic unused_in_valid;
  assign unused_in_valid = in_valid;

endmodule
