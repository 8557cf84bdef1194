// dnb_req_rsp_sync: one request and its response across two clock domains, four-phase, safe
// against a reset of either side alone.
//
// Function: the requester's access is held in a register and its request flag crosses; the
//   completer side copies it, presents it, holds the completer's response and raises the
//   acknowledge; the requester copies the response and drops the request; the completer drops
//   the acknowledge. One access in flight; a data register is stable for at least STAGES
//   cycles of the copying side before it is copied, so the data needs no synchronizer.
// Resets (common cells section): a completer reset answers the access in flight, and any
//   request still raised when the completer leaves reset, with the abort (src_rsp_abort_o, its
//   own flag crossing; the held response is not touched) instead of performing it: an access
//   across a completer reset is performed at most once and always answered. A requester reset
//   starts a reset exchange (an announce flag and its mirror) that completes before src_ready_o
//   rises; the completer mirrors only when idle, so no answer to an access from before the
//   reset reaches the requester after it.
// Latency: dst_valid_o STAGES+1 to STAGES+2 completer cycles after the requester's transfer;
//   src_rsp_valid_o STAGES+1 to STAGES+2 requester cycles after the completer's response.
// Handshakes: valid/ready on both sides (the completer answers each request once, in a later
//   cycle than it takes it); valid and data hold until ready.
module dnb_req_rsp_sync #(
    parameter int unsigned REQ_WIDTH = 32,
    parameter int unsigned RSP_WIDTH = 32,
    parameter int unsigned STAGES    = 2
) (
    // Requester domain: access in, response out
    input  logic                 src_clk_i,
    input  logic                 src_rst_ni,
    input  logic                 src_valid_i,
    output logic                 src_ready_o,
    input  logic [REQ_WIDTH-1:0] src_req_i,
    output logic                 src_rsp_valid_o,
    input  logic                 src_rsp_ready_i,
    output logic [RSP_WIDTH-1:0] src_rsp_o,
    // With src_rsp_valid_o: the completer was reset, src_rsp_o is not a response
    output logic                 src_rsp_abort_o,
    // Completer domain: access out, response in
    input  logic                 dst_clk_i,
    input  logic                 dst_rst_ni,
    output logic                 dst_valid_o,
    input  logic                 dst_ready_i,
    output logic [REQ_WIDTH-1:0] dst_req_o,
    input  logic                 dst_rsp_valid_i,
    input  logic [RSP_WIDTH-1:0] dst_rsp_i
);

  if (REQ_WIDTH < 1) begin : g_chk_req_width
    $error("dnb_req_rsp_sync: REQ_WIDTH must be at least 1");
  end
  if (RSP_WIDTH < 1) begin : g_chk_rsp_width
    $error("dnb_req_rsp_sync: RSP_WIDTH must be at least 1");
  end
  if (STAGES < 2) begin : g_chk_stages
    $error("dnb_req_rsp_sync: STAGES must be at least 2");
  end

  typedef enum logic [2:0] {
    DST_START  = 3'd0,  // first cycle after a completer reset
    DST_IDLE   = 3'd1,
    DST_ACCESS = 3'd2,  // request presented to the completer
    DST_WAIT   = 3'd3,  // waiting for the completer's response
    DST_ACK    = 3'd4,  // response held, acknowledge high
    DST_ABORT  = 3'd5   // request found raised at reset, abort flag high
  } dst_state_e;

  // Requester side
  logic                       src_announce_q;
  logic                       src_req_q;
  logic       [REQ_WIDTH-1:0] src_req_data_q;
  logic                       src_ack_sync;
  logic                       src_mirror_sync;
  logic                       src_accept;
  logic                       src_rsp_vld_q;
  logic                       src_abort_sync;
  logic                       src_rsp_load;
  logic                       src_abort_q;
  logic       [RSP_WIDTH-1:0] rsp_dst_data_q;
  // Completer side
  dst_state_e                 dst_q;
  dst_state_e                 dst_d;
  logic                       dst_req_sync;
  logic                       dst_announce_sync;
  logic                       dst_mirror_q;
  logic                       dst_ack_q;
  logic                       dst_abort_q;
  logic       [REQ_WIDTH-1:0] req_dst_data_q;
  logic       [RSP_WIDTH-1:0] dst_held_q;
  logic                       dst_capture;

  // ---------------------------------------------------------------------------------------
  // Requester domain
  // ---------------------------------------------------------------------------------------
  // Ready only with the four-phase idle (request, acknowledge and abort low) and the reset
  // exchange complete (announce and its mirror low).
  assign src_ready_o = !src_announce_q && !src_mirror_sync && !src_req_q && !src_ack_sync &&
      !src_abort_sync;
  assign src_accept = src_valid_i && src_ready_o;

  // Announce: set by the requester's reset, cleared once the completer has mirrored it.
  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_announce_q <= 1'b1;
    end else if (src_mirror_sync) begin
      src_announce_q <= 1'b0;
    end
  end

  // Request flag: up from the transfer until the response has been taken.
  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= 1'b1;
    end else if (src_rsp_vld_q && src_rsp_ready_i) begin
      src_req_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_req_data_q <= src_req_i;
    end
  end

  // One answer per request: the acknowledge (the held response is stable while it is high, and
  // after a completer reset until the next request is taken, so a late acknowledge still copies
  // this request's response) or else the abort.
  assign src_rsp_load = src_req_q && (src_ack_sync || src_abort_sync) && !src_rsp_vld_q;

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_rsp_vld_q <= 1'b0;
    end else if (src_rsp_load) begin
      src_rsp_vld_q <= 1'b1;
    end else if (src_rsp_ready_i) begin
      src_rsp_vld_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_abort_q <= 1'b0;
    end else if (src_rsp_load) begin
      src_abort_q <= !src_ack_sync;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_rsp_load && src_ack_sync) begin
      rsp_dst_data_q <= dst_held_q;
    end
  end

  assign src_rsp_valid_o = src_rsp_vld_q;
  assign src_rsp_abort_o = src_abort_q;
  assign src_rsp_o       = rsp_dst_data_q;

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_abort (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_abort_q),
      .q_o   (src_abort_sync)
  );

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_mirror (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_mirror_q),
      .q_o   (src_mirror_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Completer domain
  // ---------------------------------------------------------------------------------------
  // The request chain is not reset: it samples the requester through the completer's reset, so
  // that the first cycle after the reset sees a request raised before it (the reset lasts at
  // least STAGES cycles, integration section, resets).
  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(1'b1),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_announce (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_announce_q),
      .q_o   (dst_announce_sync)
  );

  // A request is taken only when idle and with no requester reset exchange in progress.
  assign dst_capture = (dst_q == DST_IDLE) && dst_req_sync && !dst_announce_sync && !dst_mirror_q;

  always_comb begin
    dst_d = dst_q;
    unique case (dst_q)
      // A request already raised was in flight across this reset: answer it with the abort.
      DST_START:  dst_d = dst_req_sync ? DST_ABORT : DST_IDLE;
      DST_IDLE:   if (dst_capture) dst_d = DST_ACCESS;
      DST_ACCESS: if (dst_ready_i) dst_d = DST_WAIT;
      DST_WAIT:   if (dst_rsp_valid_i) dst_d = DST_ACK;
      DST_ACK:    if (!dst_req_sync) dst_d = DST_IDLE;
      DST_ABORT:  if (!dst_req_sync) dst_d = DST_IDLE;
      default:    dst_d = DST_IDLE;
    endcase
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_q <= DST_START;
    end else begin
      dst_q <= dst_d;
    end
  end

  // The acknowledge and the abort flag leave the domain from their own flops (no decode glitch
  // reaches a chain).
  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_ack_q   <= 1'b0;
      dst_abort_q <= 1'b0;
    end else begin
      dst_ack_q   <= (dst_d == DST_ACK);
      dst_abort_q <= (dst_d == DST_ABORT);
    end
  end

  // Mirror of the requester's announce, raised only when idle (no access of the requester's
  // previous life is left here), held until the announce drops.
  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_mirror_q <= 1'b0;
    end else begin
      dst_mirror_q <= dst_announce_sync && (dst_mirror_q || dst_q == DST_IDLE);
    end
  end

  // The requester's data register is stable here: it changes only after this side's
  // acknowledge has been seen and dropped.
  always_ff @(posedge dst_clk_i) begin
    if (dst_capture) begin
      req_dst_data_q <= src_req_data_q;
    end
  end

  // Held response: written in the edge that raises the acknowledge, before the requester can
  // see it; a reset does not touch it.
  always_ff @(posedge dst_clk_i) begin
    if (dst_q == DST_WAIT && dst_rsp_valid_i) begin
      dst_held_q <= dst_rsp_i;
    end
  end

  assign dst_valid_o = (dst_q == DST_ACCESS);
  assign dst_req_o   = req_dst_data_q;

endmodule
