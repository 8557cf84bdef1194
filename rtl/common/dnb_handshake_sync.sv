// dnb_handshake_sync: multi-bit value crossing with a four-phase request/acknowledge.
//
// Function: the source accepts a value (src_valid_i and src_ready_o), holds it in a register
//   and raises a request. The request crosses through dnb_tech_sync; the destination copies
//   the held value only after seeing the synchronized request, so the data bus needs no
//   synchronizer (it is stable for at least STAGES destination cycles before it is copied).
//   The destination then raises the acknowledge, the source drops the request, the
//   destination drops the acknowledge, and the source is ready again.
// Latency: dst_valid_o STAGES+1 to STAGES+2 destination cycles after the source transfer; the
//   next source transfer about 2*(STAGES+1) source plus 2*(STAGES+1) destination cycles after.
//   One transfer in flight: for registers and rare events, not for throughput paths.
// Handshakes: valid/ready on both sides; dst_valid_o and dst_data_o hold until dst_ready_i.
// Reset: both resets are applied together (from one source through two dnb_reset_sync).
module dnb_handshake_sync #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned STAGES = 2
) (
    // Source domain
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [WIDTH-1:0] src_data_i,
    // Destination domain
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    input  logic             dst_ready_i,
    output logic [WIDTH-1:0] dst_data_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_handshake_sync: WIDTH must be at least 1");
  end
  if (STAGES < 2) begin : g_chk_stages
    $error("dnb_handshake_sync: STAGES must be at least 2");
  end

  logic             src_req_q;
  logic [WIDTH-1:0] src_data_q;
  logic             src_ack_sync;
  logic             src_accept;
  logic             dst_req_sync;
  logic             dst_ack_q;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic             dst_capture;

  // ---------------------------------------------------------------------------------------
  // Source domain: ready only when both request and acknowledge are low (four-phase idle).
  // ---------------------------------------------------------------------------------------
  assign src_ready_o = !src_req_q && !src_ack_sync;
  assign src_accept  = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= 1'b1;
    end else if (src_ack_sync) begin
      src_req_q <= 1'b0;
    end
  end

  // Held from the transfer until the request has been acknowledged and dropped.
  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------------------
  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  // Copy a new request once: not while acknowledging the previous one, and not while the
  // previous value still waits for dst_ready_i.
  assign dst_capture = dst_req_sync && !dst_ack_q && !dst_valid_q;

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_capture) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req_sync) begin
      dst_ack_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_valid_q <= 1'b0;
    end else if (dst_capture) begin
      dst_valid_q <= 1'b1;
    end else if (dst_ready_i) begin
      dst_valid_q <= 1'b0;
    end
  end

  // The source value is stable here: it changes only after the acknowledge has been seen.
  always_ff @(posedge dst_clk_i) begin
    if (dst_capture) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

endmodule
