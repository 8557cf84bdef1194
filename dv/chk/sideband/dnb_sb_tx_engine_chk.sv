// dnb_sb_tx_engine_chk: assertions for dnb_sb_tx_engine, bound from dnb_sb_bind.
//
// Checks: the message input holds valid with a stable message until ready (connected
//   crossing); every packet on the sideband words is 2 words without data or 4 with data, as
//   its header's has_data bit says, and is followed by at least one cycle with valid low (the
//   run length is counted here and checked when valid falls).
// Latency and handshakes: none; input-only module.
module dnb_sb_tx_engine_chk (
    // Sideband clock and reset
    input logic                    clk_i,
    input logic                    rst_ni,
    // Message input
    input logic                    msg_valid_i,
    input logic                    msg_ready_o,
    input dnb_pkg::sb_msg_t        msg_i,
    // Sideband words
    input logic             [31:0] sb_tx_word_o,
    input logic                    sb_tx_valid_o
);

  // Nothing is defined before the first reset: the engine's reset comes from the controller's
  // reset handshake, whose output holds a random value until its first reset edge.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned HasDataBit = 10;  // header bit of has_data in word 0

  logic [2:0] run_q;
  logic       data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q  <= '0;
      data_q <= 1'b0;
    end else if (sb_tx_valid_o) begin
      if (run_q == '0) begin
        data_q <= sb_tx_word_o[HasDataBit];
      end
      if (run_q != '1) begin
        run_q <= run_q + 3'd1;
      end
    end else begin
      run_q <= '0;
    end
  end

  a_msg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    msg_valid_i && !msg_ready_o |=> msg_valid_i && $stable(
      msg_i
  ))
  else $error("dnb_sb_tx_engine: message input dropped or changed before ready");

  a_pkt_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    !sb_tx_valid_o && (run_q != '0) |-> run_q == (data_q ? 3'd4 : 3'd2))
  else $error("dnb_sb_tx_engine: packet length does not match its has_data bit");

  a_pkt_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    sb_tx_valid_o |-> run_q < 3'd4)
  else $error("dnb_sb_tx_engine: packet longer than four words or no idle cycle after it");

endmodule
