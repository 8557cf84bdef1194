// dnb_wrr_arbiter: weighted round-robin arbiter.
//
// Function: each requester has a grant budget, reloaded to weight_i+1 at the start of a round.
//   The grant goes to the first requester, in round-robin order starting after the last one
//   granted, that requests and has budget left. When no requester that requests has budget,
//   the decision is that of a new round: all budgets count as reloaded and the grant goes to
//   the first requester in round-robin order.
// Timing: grant_o and grant_idx_o are combinational from req_i and the registered state
//   (budgets and last grant); weight_i is used only when a round starts.
// Handshakes: advance_i says the current grant was used; the state changes only then.
//   advance_i without a grant is a protocol violation (asserted in the checker).
// Reset: synchronous; all budgets empty (the first decision starts a round) and requester 0
//   first in round-robin order.
module dnb_wrr_arbiter #(
    parameter  int unsigned N           = 4,
    parameter  int unsigned WEIGHT_BITS = 4,
    localparam int unsigned IdxBits     = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Requests and weights (weight w gives w+1 grants per round)
    input  logic [      N-1:0]                  req_i,
    input  logic [      N-1:0][WEIGHT_BITS-1:0] weight_i,
    // The current grant was used
    input  logic                                advance_i,
    // Grant, one-hot or zero, and its index (0 when there is no grant)
    output logic [      N-1:0]                  grant_o,
    output logic [IdxBits-1:0]                  grant_idx_o
);

  if (N < 2) begin : g_chk_n
    $error("dnb_wrr_arbiter: N must be at least 2");
  end
  if (WEIGHT_BITS < 1) begin : g_chk_weight_bits
    $error("dnb_wrr_arbiter: WEIGHT_BITS must be at least 1");
  end

  // A budget holds up to weight+1, one bit wider than a weight.
  localparam int unsigned BudgetBits = WEIGHT_BITS + 1;
  localparam logic [IdxBits-1:0] LastIdx = IdxBits'(N - 1);

  logic [      N-1:0][BudgetBits-1:0] budget_q;
  logic [IdxBits-1:0]                 last_q;
  logic [      N-1:0]                 eligible;
  logic                               new_round;
  logic [      N-1:0]                 candidates;
  logic [      N-1:0]                 after_last;
  logic [      N-1:0]                 candidates_after_last;
  logic                               pick_found;
  logic [IdxBits-1:0]                 pick_idx;

  // ---------------------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------------------
  for (genvar i = 0; i < N; i++) begin : g_eligible
    assign eligible[i] = req_i[i] && (budget_q[i] != '0);
  end

  // Requesters with an index above the last grant come first in round-robin order.
  assign after_last            = {N{1'b1}} << last_q << 1;

  assign new_round             = (eligible == '0);
  assign candidates            = new_round ? req_i : eligible;
  assign candidates_after_last = candidates & after_last;

  // Lowest-index candidate after the last grant, else the lowest-index candidate overall:
  // this is round-robin order starting after last_q.
  always_comb begin
    pick_found = 1'b0;
    pick_idx   = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (candidates[i] && !pick_found) begin
        pick_found = 1'b1;
        pick_idx   = IdxBits'(i);
      end
    end
    if (candidates_after_last != '0) begin
      pick_found = 1'b0;
      for (int unsigned i = 0; i < N; i++) begin
        if (candidates_after_last[i] && !pick_found) begin
          pick_found = 1'b1;
          pick_idx   = IdxBits'(i);
        end
      end
    end
  end

  always_comb begin
    grant_o = '0;
    if (candidates != '0) begin
      grant_o[pick_idx] = 1'b1;
    end
  end

  assign grant_idx_o = pick_idx;

  // ---------------------------------------------------------------------------------------
  // State: budgets and last grant, updated on advance_i only
  // ---------------------------------------------------------------------------------------
  for (genvar i = 0; i < N; i++) begin : g_budget
    logic [BudgetBits-1:0] reload;

    assign reload = BudgetBits'(weight_i[i]) + 1'b1;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        budget_q[i] <= '0;
      end else if (advance_i && (candidates != '0)) begin
        if (new_round) begin
          // Reload every budget; the requester granted now uses one grant of its new budget.
          budget_q[i] <= grant_o[i] ? reload - 1'b1 : reload;
        end else if (grant_o[i]) begin
          budget_q[i] <= budget_q[i] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_q <= LastIdx;
    end else if (advance_i && (candidates != '0)) begin
      last_q <= pick_idx;
    end
  end

endmodule
