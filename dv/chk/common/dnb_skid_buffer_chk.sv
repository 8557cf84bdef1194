// dnb_skid_buffer_chk: assertions for dnb_skid_buffer, bound from dnb_common_bind.
//
// Checks: input valid held with stable data until ready (connected unit); output valid held
//   with stable data until ready (the cell); the skid entry is used only behind a full output
//   entry; in_ready_o is low exactly while the skid entry is full.
// Latency and handshakes: none; input-only module.
module dnb_skid_buffer_chk #(
    parameter int unsigned WIDTH = 32
) (
    // Ports of the checked buffer
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_o,
    // Internal skid entry flag
    input logic             skid_valid_q
);

  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("dnb_skid_buffer: in_valid_i dropped or in_data_i changed before ready");

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("dnb_skid_buffer: out_valid_o dropped or out_data_o changed before ready");

  a_skid_behind_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_o)
  else $error("dnb_skid_buffer: skid entry full with the output entry empty");

  a_ready_is_skid_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == !skid_valid_q)
  else $error("dnb_skid_buffer: in_ready_o does not match the skid entry");

endmodule
