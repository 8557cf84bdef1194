// dnb_replica_reg_chk: assertions for dnb_replica_reg, bound from dnb_common_bind.
//
// Checks: after an edge out of reset every copy holds the value d_i had at that edge (so the
//   copies are equal), and after an edge in reset every copy holds RESET_VAL.
// Latency and handshakes: none; input-only module.
module dnb_replica_reg_chk #(
    parameter int unsigned             WIDTH     = 1,
    parameter int unsigned             COPIES    = 2,
    parameter logic        [WIDTH-1:0] RESET_VAL = '0
) (
    // Ports of the checked cell
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [ WIDTH-1:0]            d_i,
    input logic [COPIES-1:0][WIDTH-1:0] q_o
);
  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    a_copy_follows :
    assert property (@(posedge clk_i) rst_ni |=> (q_o[k] == $past(d_i)))
    else $error("dnb_replica_reg: copy %0d is %0h, d_i was %0h", k, q_o[k], $past(d_i));

    a_copy_reset :
    assert property (@(posedge clk_i) !rst_ni |=> (q_o[k] == RESET_VAL))
    else $error("dnb_replica_reg: copy %0d is %0h after reset", k, q_o[k]);
  end
endmodule
