// dnb_wrr_arbiter_chk: assertions for dnb_wrr_arbiter, bound from dnb_common_bind.
//
// Checks: grant_o is one-hot or zero and only to a requester; some requester is granted when
//   any requests; grant_idx_o names the granted requester; advance_i only with a grant; with
//   no advance the previous cycle and the same requests, the grant does not change; no
//   starvation: a requester that keeps requesting is granted within StarveBound grants used
//   by others ((N-1) times 2**WEIGHT_BITS, a whole round of the others' largest budgets, plus
//   N-2 in the next round; proved in dv/formal, dnb_wrr_arbiter_fv).
// Latency and handshakes: none; input-only module.
module dnb_wrr_arbiter_chk #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_BITS = 4,
    localparam int unsigned IdxBits = (N > 1) ? $clog2(N) : 1
) (
    // Ports of the checked arbiter
    input logic               clk_i,
    input logic               rst_ni,
    input logic [      N-1:0] req_i,
    input logic               advance_i,
    input logic [      N-1:0] grant_o,
    input logic [IdxBits-1:0] grant_idx_o
);

  a_grant_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("dnb_wrr_arbiter: grant_o not one-hot or zero: %b", grant_o);

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0)
  else $error("dnb_wrr_arbiter: grant to a requester that does not request");

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (grant_o != '0))
  else $error("dnb_wrr_arbiter: requests but no grant");

  a_grant_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o != '0) |-> grant_o[grant_idx_o])
  else $error("dnb_wrr_arbiter: grant_idx_o does not name the granted requester");

  a_advance_with_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> (grant_o != '0))
  else $error("dnb_wrr_arbiter: advance_i without a grant");

  a_state_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !$past(
      advance_i
  ) && $stable(
      req_i
  ) |-> $stable(
      grant_o
  ))
  else $error("dnb_wrr_arbiter: grant changed without advance_i or a request change");

  localparam int unsigned StarveBound = (N - 1) * (1 << WEIGHT_BITS) + (N - 2);

  // Grants used by others while requester i keeps requesting without one.
  for (genvar i = 0; i < N; i++) begin : g_starve
    int unsigned wait_q;

    always @(posedge clk_i) begin
      if (!rst_ni || !req_i[i] || (advance_i && grant_o[i])) begin
        wait_q <= 0;
      end else if (advance_i && (wait_q <= StarveBound)) begin
        wait_q <= wait_q + 1;
      end
    end

    a_no_starvation :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= StarveBound)
    else $error("dnb_wrr_arbiter: requester %0d not granted within %0d grants", i, StarveBound);
  end

endmodule
