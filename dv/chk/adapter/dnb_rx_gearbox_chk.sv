// dnb_rx_gearbox_chk: assertions for dnb_rx_gearbox, bound from dnb_adapter_bind.
//
// Checks: a received chunk always finds room (the RDI receive side has no backpressure, so
//   an overrun would lose data silently); no flit is presented during a flush; once a flit
//   has been taken since the flush, a framing error (a flit position whose first granule is
//   not an exact PDS but is taken as one) or a flit cut short always marks the next flit bad;
//   before that (the gearbox joined the chunk stream inside a flit) neither marks it.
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
    // Framing error, cut flit, alignment and the bad mark of the next flit
    input logic frame_err,
    input logic ring_cut,
    input logic ring_take,
    input logic aligned_q,
    input logic lost_q
);

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) !overrun)
  else $error("dnb_rx_gearbox: chunk received without room");

  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && !bypass |=> !out_valid)
  else $error("dnb_rx_gearbox: flit presented after a flush");

  a_frame_err_marks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (frame_err || ring_cut) && (aligned_q || ring_take) && !flush_i |=> lost_q)
  else $error("dnb_rx_gearbox: a framing error or a cut flit did not mark the next flit bad");

  a_unaligned_no_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !aligned_q && !ring_take && !overrun && !lost_q |=> !lost_q)
  else $error("dnb_rx_gearbox: a flit was marked bad before the first flit since the flush");
endmodule
