// dnb_rx_gearbox_chk: assertions for dnb_rx_gearbox, bound from dnb_adapter_bind.
//
// Checks: a received chunk always finds room (the RDI receive side has no backpressure, so
//   an overrun would lose data silently); no flit is presented during a flush; a framing
//   error (a flit position whose first granule is not an exact PDS but is taken as one) always
//   marks the next flit bad.
// Latency and handshakes: none; input-only module.
module dnb_rx_gearbox_chk (
    // Clock, reset and flush of the checked gearbox
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic bypass,
    // Chunk room and flit output
    input logic overrun,
    input logic out_valid,
    // Framing error and the bad mark of the next flit
    input logic frame_err,
    input logic lost_q
);

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) !overrun)
  else $error("dnb_rx_gearbox: chunk received without room");

  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && !bypass |=> !out_valid)
  else $error("dnb_rx_gearbox: flit presented after a flush");

  a_frame_err_marks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_err && !flush_i |=> lost_q)
  else $error("dnb_rx_gearbox: a framing error did not mark the next flit bad");
endmodule
