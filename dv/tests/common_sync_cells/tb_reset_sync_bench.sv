// One configuration of the reset synchronizer test (dnb_reset_sync).
// rst_ni changes at random points inside the clock period (never on an edge) and is held for
// STAGES+2 to STAGES+12 cycles. Checked: rst_no goes low STAGES to STAGES+1 cycles after rst_ni
// goes low, and high STAGES to STAGES+1 cycles after it goes high (cycles counted as rising edges
// of clk_i after the change of rst_ni); rst_no changes only at a rising edge of clk_i and once per
// change of rst_ni.
module tb_reset_sync_bench #(
    parameter int unsigned STAGES  = 2,
    parameter int unsigned HALF_PS = 1000,
    parameter int unsigned TRIALS  = 60
) (
    output logic done_o  // this configuration has finished
);
  import dnb_dv_pkg::*;

  logic clk;
  logic rst_in_n;
  logic rst_out_n;

  dnb_reset_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_in_n),
      .rst_no(rst_out_n)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(TRIALS * 2 * (STAGES + 20) + 1000),
      .NAME      ("common_sync_cells")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done_o)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PS * 1ps) clk = ~clk;
  end

  dnb_dv_report rpt;
  int unsigned  edge_count;
  time          last_edge;
  int unsigned  out_changes;
  bit           watching;

  initial edge_count = 0;
  always begin
    @(posedge clk);
    edge_count++;
    last_edge = $time;
  end

  always @(rst_out_n) begin
    if (watching) begin
      out_changes++;
      rpt.check($time == last_edge, "rst_no changed away from a rising edge of clk_i");
    end
  end

  // Change rst_ni between edges and measure the edges until rst_no follows.
  task automatic change_and_measure(input logic value);
    int unsigned start;
    int unsigned lat;
    @(posedge clk);
    repeat ($urandom_range(80, 10)) #((2 * HALF_PS / 100) * 1ps);
    rst_in_n = value;
    start = edge_count;
    while (rst_out_n !== value) @(rst_out_n);
    lat = edge_count - start;
    rpt.check(lat >= STAGES && lat <= STAGES + 1, $sformatf(
              "rst_no went %s %0d cycles after rst_ni, spec %0d..%0d",
              value ? "high" : "low",
              lat,
              STAGES,
              STAGES + 1
              ));
  endtask

  initial begin
    int unsigned n_changes_expected;
    rpt = new($sformatf("reset_sync STAGES=%0d period %0dps", STAGES, 2 * HALF_PS));
    done_o = 1'b0;
    rst_in_n = 1'b0;
    watching = 1'b0;
    out_changes = 0;
    repeat (STAGES + 3) @(posedge clk);
    #1ps;
    rpt.check(rst_out_n == 1'b0, "rst_no not low after STAGES+3 cycles of rst_ni low");
    watching = 1'b1;
    n_changes_expected = 0;
    for (int unsigned t = 0; t < TRIALS; t++) begin
      change_and_measure(1'b1);
      repeat ($urandom_range(STAGES + 12, STAGES + 2)) @(posedge clk);
      change_and_measure(1'b0);
      repeat ($urandom_range(STAGES + 12, STAGES + 2)) @(posedge clk);
      n_changes_expected += 2;
    end
    rpt.check(out_changes == n_changes_expected, $sformatf(
              "rst_no changed %0d times, expected %0d", out_changes, n_changes_expected));
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
