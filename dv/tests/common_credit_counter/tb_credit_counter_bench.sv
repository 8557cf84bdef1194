// One configuration of the credit counter test: dnb_credit_counter against a count model.
// take_i takes at most the credits the model holds (up to the TAKE_BITS maximum); give_i
// returns at most the credits that are out (taken earlier and not yet returned), so a correct
// counter stays within 0..POOL. Checked on every cycle: avail_o equals the model, full_o agrees
// with it, and avail_o lies within 0..POOL (a value above POOL is an overflow or a wrap below
// zero). Phases with changing take and give rates drive the count to both bounds; a reset and
// a clear_i under traffic return it to POOL.
module tb_credit_counter_bench #(
    parameter int unsigned POOL        = 8,
    parameter int unsigned COUNT_BITS  = 4,
    parameter int unsigned TAKE_BITS   = 1,
    parameter int unsigned RETURN_BITS = 2,
    parameter int unsigned CYCLES      = 20000
) (
    output logic done_o  // this configuration has finished
);
  import dnb_dv_pkg::*;

  localparam int unsigned SEGMENT = 400;
  localparam int unsigned MAX_GIVE = (1 << RETURN_BITS) - 1;
  localparam int unsigned MAX_TAKE = (1 << TAKE_BITS) - 1;

  logic                   clk;
  logic                   rst_n;
  logic                   clear;
  logic [  TAKE_BITS-1:0] take;
  logic [RETURN_BITS-1:0] give;
  logic [ COUNT_BITS-1:0] avail;
  logic                   full;

  dnb_credit_counter #(
      .POOL       (POOL),
      .COUNT_BITS (COUNT_BITS),
      .TAKE_BITS  (TAKE_BITS),
      .RETURN_BITS(RETURN_BITS)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .take_i (take),
      .give_i (give),
      .avail_o(avail),
      .full_o (full)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(CYCLES + 1000),
      .NAME      ("common_credit_counter")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done_o)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  dnb_dv_report rpt;
  int unsigned  model_count;
  int unsigned  n_at_zero;
  int unsigned  n_at_pool;
  int unsigned  n_takes;
  int unsigned  n_given;

  task automatic check_cycle();
    rpt.check(int'(avail) <= POOL, $sformatf(
              "avail_o=%0d above POOL=%0d (overflow, or a wrap below zero)", avail, POOL));
    rpt.check(int'(avail) == model_count, $sformatf("avail_o=%0d, model %0d", avail, model_count));
    rpt.check(full == (model_count == POOL), $sformatf(
              "full_o=%0b with %0d of %0d credits", full, model_count, POOL));
    if (model_count == 0) n_at_zero++;
    if (model_count == POOL) n_at_pool++;
    n_takes += int'(take);
    n_given += int'(give);
    if (int'(take) > model_count) rpt.error("test bench took more credits than held");
    if (clear) model_count = POOL;
    else model_count = model_count - int'(take) + int'(give);
    if (model_count > POOL) rpt.error("test bench returned more credits than were out");
  endtask

  initial begin
    int unsigned take_pct;
    int unsigned give_pct;
    int unsigned out_credits;
    logic [RETURN_BITS-1:0] amount;
    logic [TAKE_BITS-1:0] take_amount;
    rpt = new(
        $sformatf(
            "credit_counter POOL=%0d COUNT_BITS=%0d RETURN_BITS=%0d", POOL, COUNT_BITS, RETURN_BITS
        )
    );
    done_o = 1'b0;
    rst_n = 1'b0;
    clear = 1'b0;
    take = '0;
    give = '0;
    model_count = POOL;
    n_at_zero = 0;
    n_at_pool = 0;
    n_takes = 0;
    n_given = 0;
    take_pct = 50;
    give_pct = 50;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(posedge clk);
      if (rst_n) check_cycle();
      else model_count = POOL;
      if (cyc % SEGMENT == 0) begin
        take_pct = $urandom_range(4, 0) * 25;
        give_pct = $urandom_range(4, 0) * 25;
      end
      if (cyc >= CYCLES / 2 && cyc < CYCLES / 2 + 2) begin
        rst_n <= 1'b0;
        take  <= '0;
        give  <= '0;
      end else begin
        rst_n <= 1'b1;
        // A clear under traffic, once per segment on average.
        clear <= ($urandom_range(SEGMENT - 1, 0) == 0);
        // model_count is the count in the next cycle, before that cycle's take and give.
        take_amount = 0;
        if (model_count != 0 && $urandom_range(99, 0) < take_pct) begin
          take_amount =
              TAKE_BITS'($urandom_range((model_count < MAX_TAKE) ? model_count : MAX_TAKE, 1));
        end
        take <= take_amount;
        out_credits = POOL - model_count;
        amount = 0;
        if (out_credits != 0 && $urandom_range(99, 0) < give_pct) begin
          amount =
              RETURN_BITS'($urandom_range((out_credits < MAX_GIVE) ? out_credits : MAX_GIVE, 1));
        end
        give <= amount;
      end
    end
    @(posedge clk);
    rpt.check(n_at_zero > 0, "the count never reached zero");
    rpt.check(n_at_pool > 0, "the count never reached POOL");
    rpt.info($sformatf(
             "takes=%0d credits given=%0d cycles at zero=%0d at POOL=%0d",
             n_takes,
             n_given,
             n_at_zero,
             n_at_pool
             ));
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
