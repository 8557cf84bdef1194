// dnb_req_rsp_sync_chk: assertions for dnb_req_rsp_sync, bound from dnb_common_bind.
//
// Checks: valid and data hold until ready on every handshake; one access in flight on each
//   side (no transfer while one is open, a response only to an open access, the completer's
//   response in a later cycle); every answer follows exactly one performed access, except an
//   abort, which follows at most one and only a completer reset during the access or shortly
//   before it (a request raised within RECENT completer cycles after a completer reset may meet
//   the abort of the previous request's flag, which the completer found raised).
// The counts compare the two domains' events in simulation time (checker only, not a design
//   path). Latency and handshakes: none; input-only module.
module dnb_req_rsp_sync_chk #(
    parameter int unsigned REQ_WIDTH = 32,
    parameter int unsigned RSP_WIDTH = 32,
    parameter int unsigned STAGES    = 2
) (
    // Requester domain
    input logic                 src_clk_i,
    input logic                 src_rst_ni,
    input logic                 src_valid_i,
    input logic                 src_ready_o,
    input logic [REQ_WIDTH-1:0] src_req_i,
    input logic                 src_rsp_valid_o,
    input logic                 src_rsp_ready_i,
    input logic [RSP_WIDTH-1:0] src_rsp_o,
    input logic                 src_rsp_abort_o,
    // Completer domain
    input logic                 dst_clk_i,
    input logic                 dst_rst_ni,
    input logic                 dst_valid_o,
    input logic                 dst_ready_i,
    input logic [REQ_WIDTH-1:0] dst_req_o,
    input logic                 dst_rsp_valid_i
);

  logic src_reset_seen;
  logic dst_reset_seen;
  logic src_open;  // an accepted access not yet answered
  logic dst_open;  // a presented access not yet answered by the completer
  int unsigned dst_performed;  // accesses the completer took
  int unsigned dst_resets;  // completer cycles in reset
  int unsigned performed_at_accept;
  int unsigned resets_at_accept;
  int unsigned dst_since_reset;  // completer cycles since its last reset cycle (saturating)
  int unsigned since_reset_at_accept;

  // The ambiguous window after a completer reset: the request flag's way to the completer and
  // the abort flag's way back, with margin.
  localparam int unsigned Recent = 4 * (STAGES + 2);

  initial begin
    src_reset_seen = 1'b0;
    dst_reset_seen = 1'b0;
    dst_performed = 0;
    dst_resets = 0;
    dst_since_reset = 0;
  end

  always @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_reset_seen <= 1'b1;
      src_open <= 1'b0;
    end else if (src_valid_i && src_ready_o) begin
      src_open <= 1'b1;
      performed_at_accept <= dst_performed;
      resets_at_accept <= dst_resets;
      since_reset_at_accept <= dst_since_reset;
    end else if (src_rsp_valid_o && src_rsp_ready_i) begin
      src_open <= 1'b0;
    end
  end

  always @(posedge dst_clk_i) begin
    dst_since_reset <= !dst_rst_ni ? 0 : (dst_since_reset < Recent ? dst_since_reset + 1 : Recent);
  end

  always @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_reset_seen <= 1'b1;
      dst_open <= 1'b0;
      dst_resets <= dst_resets + 1;
    end else if (dst_valid_o && dst_ready_i) begin
      dst_open <= 1'b1;
      dst_performed <= dst_performed + 1;
    end else if (dst_rsp_valid_i) begin
      dst_open <= 1'b0;
    end
  end

  // Requester side ----------------------------------------------------------------------------
  a_src_valid_held :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_valid_i && !src_ready_o |=> src_valid_i && $stable(
      src_req_i
  ))
  else $error("dnb_req_rsp_sync: src_valid_i dropped or src_req_i changed before ready");

  a_src_rsp_held :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_rsp_valid_o && !src_rsp_ready_i |=> src_rsp_valid_o && $stable(
      src_rsp_o
  ) && $stable(
      src_rsp_abort_o
  ))
  else $error("dnb_req_rsp_sync: response dropped or changed before src_rsp_ready_i");

  a_src_one_open :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_open |-> !src_ready_o)
  else $error("dnb_req_rsp_sync: ready while an access is open");

  a_src_rsp_to_open :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_rsp_valid_o |-> src_open)
  else $error("dnb_req_rsp_sync: response without an open access");

  // An answer (not an abort) follows exactly one performed access; an abort at most one, and
  // only after a completer reset since the access was accepted.
  a_src_performed_once :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_rsp_valid_o && src_rsp_ready_i && !src_rsp_abort_o |->
      dst_performed - performed_at_accept == 1)
  else
    $error(
        "dnb_req_rsp_sync: answer after %0d performed accesses", dst_performed - performed_at_accept
    );

  a_src_abort_at_most_once :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_rsp_valid_o && src_rsp_ready_i && src_rsp_abort_o |->
      dst_performed - performed_at_accept <= 1 &&
      (dst_resets != resets_at_accept || since_reset_at_accept < Recent))
  else
    $error(
        "dnb_req_rsp_sync: abort after %0d performed accesses, %0d completer resets",
        dst_performed - performed_at_accept,
        dst_resets - resets_at_accept
    );

  // Completer side ----------------------------------------------------------------------------
  a_dst_valid_held :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_reset_seen)
    dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_req_o
  ))
  else $error("dnb_req_rsp_sync: dst_valid_o dropped or dst_req_o changed before ready");

  a_dst_one_open :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_reset_seen)
    dst_open |-> !dst_valid_o)
  else $error("dnb_req_rsp_sync: a second access presented before the response");

  a_dst_rsp_to_open :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_reset_seen)
    dst_rsp_valid_i |-> dst_open)
  else $error("dnb_req_rsp_sync: completer response without an open access");

endmodule
