// dnb_stream_fv_shadow: formal shadow of a one-clock valid/ready buffer (FIFO, skid, slice).
//
// Function: counts the words accepted and not yet delivered (held_q) from the two handshakes
//   only, and follows one word chosen by the free input track_i through the buffer. Asserted
//   after the first reset, outside reset and flush: no overflow (held never above CAPACITY),
//   no word delivered that was not accepted (no underflow or duplication), every held word
//   offered (out_valid_i while held_q is not zero: no word lost or kept back), the tracked
//   word delivered exactly when the words ahead of it have left (data order), and output valid
//   and data held until ready. FALL_THROUGH: a word may leave in the cycle it arrives at an
//   empty buffer.
// Latency and handshakes: none; it only watches. Used by the sby harnesses in this folder.
module dnb_stream_fv_shadow #(
    parameter int unsigned WIDTH        = 4,
    parameter int unsigned CAPACITY     = 2,
    parameter bit          FALL_THROUGH = 1'b0
) (
    // Clock, reset and flush of the watched buffer
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    // Input handshake
    input logic             in_valid_i,
    input logic             in_ready_i,
    input logic [WIDTH-1:0] in_data_i,
    // Output handshake
    input logic             out_valid_i,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_i,
    // Free choice of the word to track
    input logic             track_i
);

  localparam int unsigned CntBits = $clog2(CAPACITY + 2);

  logic               in_fire;
  logic               out_fire;
  logic               started_q = 1'b0;
  logic [CntBits-1:0] held_q;
  logic               tracking_q;
  logic [CntBits-1:0] ahead_q;
  logic [  WIDTH-1:0] tracked_q;
  logic               capture;
  logic               bypass_tracked;
  logic               hold_q;
  logic [  WIDTH-1:0] hold_data_q;
  logic               check;

  assign in_fire  = in_valid_i && in_ready_i;
  assign out_fire = out_valid_i && out_ready_i;
  assign check    = started_q && rst_ni && !flush_i;
  // The tracked word passes straight through in its own cycle (fall-through, empty buffer).
  assign bypass_tracked = FALL_THROUGH && in_fire && out_fire && (held_q == '0);
  assign capture  = in_fire && track_i && !tracking_q && !bypass_tracked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      held_q     <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      hold_q     <= 1'b0;
    end else begin
      held_q <= held_q + CntBits'(in_fire) - CntBits'(out_fire);
      if (capture) begin
        tracking_q <= 1'b1;
        tracked_q  <= in_data_i;
        ahead_q    <= held_q - CntBits'(out_fire);
      end else if (tracking_q && out_fire) begin
        tracking_q <= (ahead_q != '0);
        ahead_q    <= ahead_q - 1'b1;
      end
      hold_q      <= out_valid_i && !out_ready_i;
      hold_data_q <= out_data_i;
    end
  end

  always_comb begin
    if (check) begin
      assert (32'(held_q) <= CAPACITY);
      assert (!(in_fire && !out_fire && (32'(held_q) == CAPACITY)));
      assert (!(out_fire && (held_q == '0) && !(FALL_THROUGH && in_fire)));
      assert ((held_q == '0) || out_valid_i);
      assert (!(out_fire && tracking_q && (ahead_q == '0) && (out_data_i != tracked_q)));
      assert (!(bypass_tracked && (out_data_i != in_data_i)));
      assert (!hold_q || (out_valid_i && (out_data_i == hold_data_q)));
    end
  end

endmodule
