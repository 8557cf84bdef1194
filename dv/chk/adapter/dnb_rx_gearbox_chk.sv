// dnb_rx_gearbox_chk: assertions for dnb_rx_gearbox, bound from dnb_adapter_bind.
//
// Checks: a received chunk always finds room (the RDI receive side has no backpressure, so
//   an overrun would lose data silently); no flit is presented during a flush.
// Latency and handshakes: none; input-only module.
module dnb_rx_gearbox_chk (
    // Clock, reset and flush of the checked gearbox
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic bypass,
    // Chunk room and flit output
    input logic overrun,
    input logic out_valid
);

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) !overrun)
  else $error("dnb_rx_gearbox: chunk received without room");

  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && !bypass |=> !out_valid)
  else $error("dnb_rx_gearbox: flit presented after a flush");

endmodule
