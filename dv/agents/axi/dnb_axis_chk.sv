// dnb_axis_chk: AXI4-Stream protocol checker (input only). Concurrent assertions: TVALID low
// in reset; once high, TVALID holds with stable TDATA, TKEEP, TLAST, TDEST and TUSER until
// TREADY; with CHECK_KEEP, TKEEP is all ones on a beat without TLAST and contiguous from byte 0
// (and not empty) on a TLAST beat, the rule of the protocol section of the specification (an
// input port that must tolerate other patterns is checked with CHECK_KEEP = 0); with ABORT_OK
// (an output that closes packets cut by a link loss) a TLAST beat may also be the abort beat of
// that section: TKEEP all zero, TUSER all ones, TDATA zero.
module dnb_axis_chk #(
    parameter int unsigned DATA_BITS  = 1024,
    parameter int unsigned DEST_BITS  = 8,
    parameter int unsigned USER_BITS  = 8,
    parameter bit          CHECK_KEEP = 1'b1,
    parameter bit          ABORT_OK   = 1'b0,
    parameter string       NAME       = "axis"
) (
    // Clock and reset of the port
    input logic                   clk_i,
    input logic                   rst_ni,
    // Stream
    input logic [  DATA_BITS-1:0] t_data,
    input logic [DATA_BITS/8-1:0] t_keep,
    input logic                   t_last,
    input logic [  DEST_BITS-1:0] t_dest,
    input logic [  USER_BITS-1:0] t_user,
    input logic                   t_valid,
    input logic                   t_ready
);
  localparam int unsigned KB = DATA_BITS / 8;

  function automatic bit keep_ok(logic [KB-1:0] keep, logic last, logic [USER_BITS-1:0] user,
                                 logic [DATA_BITS-1:0] data);
    if (!last) return keep == '1;
    if (ABORT_OK && keep == '0) return user == '1 && data == '0;
    return keep != '0 && ((keep & (keep + KB'(1))) == '0);
  endfunction

  // Set at the first rising edge: $past has no value before it.
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  a_reset_valid :
  assert property (@(posedge clk_i) started_q && !rst_ni && $past(!rst_ni) |-> !t_valid)
  else $error("%s: TVALID high in reset", NAME);

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t_valid && !t_ready |=>
                   t_valid && $stable(
      {t_data, t_keep, t_last, t_dest, t_user}
  ))
  else $error("%s: stream beat dropped or changed before TREADY", NAME);

  if (CHECK_KEEP) begin : g_keep
    a_keep :
    assert property (@(posedge clk_i) disable iff (!rst_ni) t_valid |-> keep_ok(
        t_keep, t_last, t_user, t_data
    ))
    else $error("%s: TKEEP %h not allowed (TLAST %0b)", NAME, t_keep, t_last);
  end
endmodule
