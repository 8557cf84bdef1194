// dnb_reg_slice_chk: assertions for dnb_reg_slice, bound from dnb_common_bind.
//
// Checks: input valid held with stable data until ready (the connected source); output valid held
//   with stable data until ready (the register); a word taken on the input is the next output
//   word, in the next cycle; in_ready_o is high exactly while the register is empty or its word
//   leaves.
// Latency and handshakes: none; input-only module.
module dnb_reg_slice_chk #(
    parameter int unsigned WIDTH = 32
) (
    // Ports of the checked register
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_o
);

  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("dnb_reg_slice: in_valid_i dropped or in_data_i changed before ready");

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("dnb_reg_slice: out_valid_o dropped or out_data_o changed before ready");

  a_word_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_ready_o |=> out_valid_o && (out_data_o == $past(
      in_data_i
  )))
  else $error("dnb_reg_slice: a word taken on the input is not the next output word");

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == (!out_valid_o || out_ready_i))
  else $error("dnb_reg_slice: in_ready_o does not follow the register's state");

endmodule
