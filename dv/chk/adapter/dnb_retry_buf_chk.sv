// dnb_retry_buf_chk: assertions for dnb_retry_buf, bound from dnb_retry_bind.
//
// Checks: never a read and a write in one cycle (one-port RAM). The buffer has no reset; the
//   transmitter's controls are exclusive by construction, also before its reset.
// Latency and handshakes: none; input-only module.
module dnb_retry_buf_chk (
    // Signals of the checked buffer
    input logic clk_i,
    input logic wr_en_i,
    input logic rd_en_i
);

  a_one_access :
  assert property (@(posedge clk_i) !(wr_en_i && rd_en_i))
  else $error("dnb_retry_buf: read and write in one cycle");

endmodule
