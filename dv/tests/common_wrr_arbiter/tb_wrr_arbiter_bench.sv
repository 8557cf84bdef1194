// One configuration of the weighted round-robin arbiter test (dnb_wrr_arbiter).
// Every cycle: grant_o is one-hot or zero, is zero only when nothing requests, goes only to a
// requester, and grant_idx_o names the granted requester; when advance_i was low and req_i and
// weight_i did not change, the grant does not change (state moves only on advance_i).
// Share phases: all requesters busy, random weights, advance_i random; after K whole rounds of
// sum(w+1) used grants counted from reset, requester i must have exactly K*(w_i+1) grants.
// Wait phases: random requests, each held until it is granted with advance_i; no requester may
// see more than sum(w_j+1) used grants go to others while it requests.
module tb_wrr_arbiter_bench #(
    parameter int unsigned N           = 4,
    parameter int unsigned WEIGHT_BITS = 2,
    parameter int unsigned PHASES      = 8,
    parameter int unsigned ROUNDS      = 40,
    parameter int unsigned WAIT_CYCLES = 3000
) (
    output logic done_o  // this configuration has finished
);
  import dnb_dv_pkg::*;

  localparam int unsigned IDX_BITS = (N > 1) ? $clog2(N) : 1;

  logic                                 clk;
  logic                                 rst_n;
  logic [       N-1:0]                  req;
  logic [       N-1:0][WEIGHT_BITS-1:0] weight;
  logic                                 advance;
  logic [       N-1:0]                  grant;
  logic [IDX_BITS-1:0]                  grant_idx;
  logic                                 done;

  assign done_o = done;

  dnb_wrr_arbiter #(
      .N          (N),
      .WEIGHT_BITS(WEIGHT_BITS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .weight_i   (weight),
      .advance_i  (advance),
      .grant_o    (grant),
      .grant_idx_o(grant_idx)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(PHASES * (ROUNDS * N * (1 << WEIGHT_BITS) * 3 + WAIT_CYCLES + 20) + 1000),
      .NAME      ("common_wrr_arbiter")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  dnb_dv_report                          rpt;
  // Values of the previous cycle, for the check that the grant holds without advance_i.
  logic         [N-1:0]                  prev_req;
  logic         [N-1:0][WEIGHT_BITS-1:0] prev_weight;
  logic         [N-1:0]                  prev_grant;
  bit                                    prev_hold;
  int unsigned                           max_wait_seen;
  int unsigned                           n_wait_over;
  // Waits over sum(w+1), the round length: reported only (the bound is the one below).
  int unsigned                           n_wait_over_alt;

  // Checks of the grant in the cycle that ends at this rising edge.
  task automatic check_grant();
    int unsigned ones;
    ones = $countones(grant);
    rpt.check(ones <= 1, $sformatf("grant_o=%b is not one-hot", grant));
    rpt.check((grant & ~req) == '0, $sformatf("grant_o=%b to a non-requester, req_i=%b", grant, req
              ));
    rpt.check((req == '0) || (grant != '0), $sformatf("no grant with req_i=%b", req));
    if (ones == 1) begin
      rpt.check(grant[grant_idx] == 1'b1, $sformatf(
                "grant_idx_o=%0d but grant_o=%b", grant_idx, grant));
    end
    if (prev_hold && req == prev_req && weight == prev_weight) begin
      rpt.check(grant == prev_grant, $sformatf(
                "grant moved from %b to %b without advance_i", prev_grant, grant));
    end
    prev_req = req;
    prev_weight = weight;
    prev_grant = grant;
    prev_hold = !advance;
  endtask

  function automatic int unsigned round_length();
    int unsigned sum;
    sum = 0;
    for (int i = 0; i < N; i++) sum += int'(weight[i]) + 1;
    return sum;
  endfunction

  task automatic reset_with_weights();
    rst_n   <= 1'b0;
    req     <= '0;
    advance <= 1'b0;
    for (int i = 0; i < N; i++) weight[i] <= WEIGHT_BITS'($urandom);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    prev_hold = 1'b0;
  endtask

  // All requesters busy for ROUNDS whole rounds of used grants.
  task automatic share_phase(input int unsigned adv_pct);
    int unsigned count [N];
    int unsigned used;
    int unsigned total;
    reset_with_weights();
    total = ROUNDS * round_length();
    for (int i = 0; i < N; i++) count[i] = 0;
    used = 0;
    req <= '1;
    advance <= ($urandom_range(99, 0) < adv_pct);
    while (used < total) begin
      @(posedge clk);
      check_grant();
      if (advance && grant != '0) begin
        count[grant_idx]++;
        used++;
      end
      advance <= ($urandom_range(99, 0) < adv_pct);
    end
    advance <= 1'b0;
    for (int i = 0; i < N; i++) begin
      rpt.check(count[i] == ROUNDS * (int'(weight[i]) + 1), $sformatf(
                "requester %0d weight %0d: %0d of %0d grants, expected %0d",
                i,
                weight[i],
                count[i],
                total,
                ROUNDS * (int'(weight[i]) + 1)
                ));
    end
  endtask

  // Random requests held until granted; the wait of each requester is counted in used grants.
  task automatic wait_phase(input int unsigned req_pct, input int unsigned adv_pct);
    int unsigned waited[N];
    int unsigned bound;
    logic [N-1:0] next_req;
    reset_with_weights();
    bound = round_length();
    for (int i = 0; i < N; i++) waited[i] = 0;
    for (int i = 0; i < N; i++) next_req[i] = ($urandom_range(99, 0) < req_pct);
    req <= next_req;
    advance <= (next_req != '0) && ($urandom_range(99, 0) < adv_pct);
    for (int unsigned cyc = 0; cyc < WAIT_CYCLES; cyc++) begin
      @(posedge clk);
      check_grant();
      next_req = req;
      if (advance && grant != '0) begin
        for (int i = 0; i < N; i++) begin
          if (grant[i]) begin
            waited[i]   = 0;
            // The granted requester may keep requesting or drop its request.
            next_req[i] = ($urandom_range(99, 0) < req_pct);
          end else if (req[i]) begin
            waited[i]++;
            if (waited[i] > max_wait_seen) max_wait_seen = waited[i];
            // Specified bound: sum over j != i of (w_j+1), plus N-1.
            if (waited[i] == bound - (int'(weight[i]) + 1) + N) n_wait_over++;
            if (waited[i] == bound + 1) n_wait_over_alt++;
            rpt.check(waited[i] <= bound - (int'(weight[i]) + 1) + N - 1, $sformatf(
                      "requester %0d waited %0d used grants, bound %0d, weights %h",
                      i,
                      waited[i],
                      bound - (int'(weight[i]) + 1) + N - 1,
                      weight
                      ));
          end
        end
      end
      for (int i = 0; i < N; i++) begin
        if (!req[i]) begin
          waited[i]   = 0;
          next_req[i] = ($urandom_range(99, 0) < req_pct);
        end
      end
      req <= next_req;
      // advance_i only reports a used grant, so it is driven only while someone requests.
      advance <= (next_req != '0) && ($urandom_range(99, 0) < adv_pct);
    end
  endtask

  initial begin
    rpt = new($sformatf("wrr_arbiter N=%0d WEIGHT_BITS=%0d", N, WEIGHT_BITS));
    done = 1'b0;
    rst_n = 1'b0;
    req = '0;
    weight = '0;
    advance = 1'b0;
    prev_hold = 1'b0;
    prev_req = '0;
    prev_weight = '0;
    prev_grant = '0;
    max_wait_seen = 0;
    n_wait_over = 0;
    n_wait_over_alt = 0;
    repeat (3) @(posedge clk);
    for (int unsigned p = 0; p < PHASES; p++) begin
      share_phase((p % 2 == 0) ? 100 : 60);
      wait_phase($urandom_range(4, 1) * 25, (p % 2 == 0) ? 100 : 70);
    end
    @(posedge clk);
    $display("MEASURED common_wrr_arbiter N=%0d WEIGHT_BITS=%0d longest wait %0d used grants", N,
             WEIGHT_BITS, max_wait_seen);
    rpt.info($sformatf(
             "waits over the bound sum_(j!=i)(w_j+1)+N-1: %0d; over sum(w+1): %0d",
             n_wait_over,
             n_wait_over_alt
             ));
    rpt.summary();
    done = 1'b1;
  end
endmodule
