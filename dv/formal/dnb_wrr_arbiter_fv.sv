// dnb_wrr_arbiter_fv: formal harness of dnb_wrr_arbiter (SymbiYosys, wrr_arbiter.sby).
//
// Function: drives the arbiter from free inputs and proves, in every reachable state: the
//   grant is one-hot or zero, goes only to a requester, and is given whenever one requests;
//   grant_idx_o names it; and no starvation: a requester that keeps requesting is granted
//   within StarveBound used grants (advance_i) of others. The bound: with a budget left it
//   waits for each other requester at most once (round-robin order); with none left, the
//   others use at most their whole budgets (N-1 times 2**WEIGHT_BITS) before a new round,
//   whose first grant follows the last one granted (one of the others): at most N-2 more.
//   Assumed: reset in the first cycle; advance_i only with a grant (the checker's rule).
// Properties are immediate assertions (the form Yosys
//   proves); the same properties are concurrent SVA in dnb_wrr_arbiter_chk.
module dnb_wrr_arbiter_fv #(
    parameter  int unsigned N           = 3,
    parameter  int unsigned WEIGHT_BITS = 2,
    localparam int unsigned IdxBits     = $clog2(N)
) (
    // Clock and free inputs
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [N-1:0]                  req_i,
    input logic [N-1:0][WEIGHT_BITS-1:0] weight_i,
    input logic                          advance_i
);

  localparam int unsigned StarveBound = (N - 1) * (1 << WEIGHT_BITS) + (N - 2);
  localparam int unsigned WaitBits = $clog2(StarveBound + 2);

  logic [      N-1:0] grant;
  logic [IdxBits-1:0] grant_idx;
  logic               init_q = 1'b1;

  dnb_wrr_arbiter #(
      .N          (N),
      .WEIGHT_BITS(WEIGHT_BITS)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .weight_i   (weight_i),
      .advance_i  (advance_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!(grant != '0)) begin
      assume (!advance_i);
    end
  end

  // Grants of others used while requester i keeps requesting without a grant.
  logic [N-1:0][WaitBits-1:0] wait_q;

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i] || (advance_i && grant[i])) begin
        wait_q[i] <= '0;
      end else if (advance_i && (wait_q[i] <= WaitBits'(StarveBound))) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    always_comb begin
      if (!init_q && rst_ni) begin
        assert (wait_q[i] <= WaitBits'(StarveBound));
      end
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req_i) == '0);
      assert ((req_i == '0) || (grant != '0));
      assert ((grant == '0) || grant[grant_idx]);
    end
  end

endmodule
