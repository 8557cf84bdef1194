// dnb_reset_sync_chk: assertions for dnb_reset_sync, bound from dnb_common_bind.
//
// Checks: rst_no is low once the request rst_ni has been low for STAGES cycles, and high once
//   the request has been high for STAGES cycles (the bounds of the specified latency).
// Latency and handshakes: none; input-only module.
module dnb_reset_sync_chk #(
    parameter int unsigned STAGES = 2
) (
    // Signals of the checked reset synchronizer
    input logic clk_i,
    input logic rst_ni,
    input logic rst_no
);

  a_assert_latency :
  assert property (@(posedge clk_i) (!rst_ni) [* STAGES] |=> !rst_no)
  else $error("dnb_reset_sync: rst_no still high STAGES+1 cycles after the request");

  a_release_latency :
  assert property (@(posedge clk_i) rst_ni [* STAGES] |=> rst_no)
  else $error("dnb_reset_sync: rst_no still low STAGES+1 cycles after the release");

endmodule
