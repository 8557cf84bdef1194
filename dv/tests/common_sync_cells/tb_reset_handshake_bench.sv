// One clock pair of the reset handshake test (dnb_reset_handshake, common cells section).
// A dnb_async_fifo from side A to side B is reset by the cell's two outputs. Side A writes a
// count that restarts at 0 whenever A's output reset is low; side B reads with random
// backpressure. Resets of one cycle up to a few cycles come at random on A, on B or on both,
// some while the exchange of the last one is still running. Checked: after each reset both
// outputs go low and then high again within a bound; while B's output is high, B reads the
// count 0, 1, 2, ... from the restart after its latest low phase: no word from before a reset
// is read after it, and none written after it is lost or repeated.
module tb_reset_handshake_bench #(
    parameter int unsigned A_HALF_PS   = 1000,
    parameter int unsigned B_HALF_PS   = 5000,
    parameter int unsigned B_OFFSET_PS = 377,
    parameter int unsigned TRIALS      = 80
) (
    output logic done_o  // this clock pair has finished
);
  import dnb_dv_pkg::*;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned SLOW_HALF_PS = (A_HALF_PS > B_HALF_PS) ? A_HALF_PS : B_HALF_PS;
  // Exchange bound: four synchronizer crossings and registers, in cycles of the slower clock.
  localparam int unsigned BOUND_PS = 2 * SLOW_HALF_PS * 24;

  logic             a_clk;
  logic             b_clk;
  logic             a_rst_in_n;
  logic             b_rst_in_n;
  logic             a_rst_n;
  logic             b_rst_n;
  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_count_q;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;

  dnb_reset_handshake u_dut (
      .a_clk_i (a_clk),
      .a_rst_ni(a_rst_in_n),
      .a_rst_no(a_rst_n),
      .b_clk_i (b_clk),
      .b_rst_ni(b_rst_in_n),
      .b_rst_no(b_rst_n)
  );

  dnb_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(4)
  ) u_fifo (
      .wr_clk_i  (a_clk),
      .wr_rst_ni (a_rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_count_q),
      .rd_clk_i  (b_clk),
      .rd_rst_ni (b_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(TRIALS * (BOUND_PS / (2 * A_HALF_PS) + 200) + 5000),
      .NAME      ("common_sync_cells")
  ) u_watchdog (
      .clk_i (a_clk),
      .done_i(done_o)
  );

  initial begin
    a_clk = 1'b0;
    forever #(A_HALF_PS * 1ps) a_clk = ~a_clk;
  end

  initial begin
    b_clk = 1'b0;
    #(B_OFFSET_PS * 1ps);
    forever #(B_HALF_PS * 1ps) b_clk = ~b_clk;
  end

  dnb_dv_report rpt;
  int unsigned n_read;
  bit checking;

  initial begin
    n_read   = 0;
    checking = 1'b0;
  end

  // Side A: the count restarts while A's output reset is low; a word is offered at random.
  always @(posedge a_clk) begin
    if (!a_rst_n) begin
      wr_count_q <= '0;
      wr_valid   <= 1'b0;
    end else begin
      if (wr_valid && wr_ready) begin
        wr_count_q <= wr_count_q + WIDTH'(1);
      end
      if (!wr_valid || wr_ready) begin
        wr_valid <= ($urandom_range(99) < 70);
      end
    end
  end

  // Side B: the expected count restarts with B's output reset.
  logic [WIDTH-1:0] rd_expect_q;

  always @(posedge b_clk) begin
    if (!b_rst_n) begin
      rd_expect_q <= '0;
      rd_ready    <= 1'b0;
    end else begin
      rd_ready <= ($urandom_range(99) < 60);
      if (rd_valid && rd_ready) begin
        n_read <= n_read + 1;
        if (checking) begin
          rpt.check(rd_data == rd_expect_q, $sformatf(
                    "B read %0d, expected %0d after its latest reset", rd_data, rd_expect_q));
        end
        rd_expect_q <= rd_expect_q + WIDTH'(1);
      end
    end
  end

  // Reset one side (0: A, 1: B, 2: both) for a few of its cycles, synchronous to its clock.
  task automatic pulse(int unsigned which, int unsigned cycles);
    fork
      if (which != 1) begin
        @(posedge a_clk);
        a_rst_in_n <= 1'b0;
        repeat (cycles) @(posedge a_clk);
        a_rst_in_n <= 1'b1;
      end
      if (which != 0) begin
        @(posedge b_clk);
        b_rst_in_n <= 1'b0;
        repeat (cycles) @(posedge b_clk);
        b_rst_in_n <= 1'b1;
      end
    join
  endtask

  // After a reset: both outputs low at some time, then both high, within the bound.
  task automatic expect_exchange(string what);
    bit  a_low = 1'b0;
    bit  b_low = 1'b0;
    time t0 = $time;
    while ((!a_low || !b_low || !a_rst_n || !b_rst_n) && ($time - t0 < BOUND_PS * 1ps)) begin
      @(a_clk or b_clk);
      if (!a_rst_n) a_low = 1'b1;
      if (!b_rst_n) b_low = 1'b1;
    end
    rpt.check(a_low && b_low, $sformatf("%s: output low on A %0b, on B %0b", what, a_low, b_low));
    rpt.check(a_rst_n && b_rst_n, $sformatf(
              "%s: outputs not both high within %0d ps", what, BOUND_PS));
  endtask

  initial begin
    int unsigned which;
    int unsigned len;
    int unsigned gap;
    rpt = new($sformatf("reset_handshake A %0dps B %0dps", 2 * A_HALF_PS, 2 * B_HALF_PS));
    done_o = 1'b0;
    a_rst_in_n = 1'b0;
    b_rst_in_n = 1'b0;
    repeat (8) @(posedge b_clk);
    repeat (8) @(posedge a_clk);
    a_rst_in_n <= 1'b1;
    b_rst_in_n <= 1'b1;
    expect_exchange("power-up");
    checking = 1'b1;
    for (int unsigned t = 0; t < TRIALS; t++) begin
      which = $urandom_range(2);
      len   = $urandom_range(4, 1);
      pulse(which, len);
      // Now and then a second reset while the first one's exchange runs.
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(6, 1)) @(posedge a_clk);
        pulse($urandom_range(2), $urandom_range(3, 1));
      end
      expect_exchange($sformatf("trial %0d (side %0d, %0d cycles)", t, which, len));
      gap = $urandom_range(60, 10);
      repeat (gap) @(posedge b_clk);
    end
    rpt.check(n_read > TRIALS, $sformatf("only %0d words read", n_read));
    rpt.info($sformatf("%0d words read over %0d trials", n_read, TRIALS));
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
