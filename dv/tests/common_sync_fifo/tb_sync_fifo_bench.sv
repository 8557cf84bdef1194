// One configuration of the synchronous FIFO test: dnb_sync_fifo against a queue model.
// Random valid and ready with changing rates, flush, and a reset under traffic. Checked on every
// cycle: count_o equals the model's word count; in_ready_o is not-full (FALL_THROUGH=0) or high
// whenever not full (FALL_THROUGH=1, where a full FIFO may also accept a word in a cycle it is
// read); out_valid_o is non-empty (or, with FALL_THROUGH=1, a word offered to an empty FIFO);
// out_data_o is the model's oldest word (or the offered word when empty with fall-through).
// Flush is driven only in cycles with in_valid_i and out_ready_i low.
module tb_sync_fifo_bench #(
    parameter int unsigned WIDTH        = 16,
    parameter int unsigned DEPTH        = 4,
    parameter int unsigned FALL_THROUGH = 0,
    parameter int unsigned CYCLES       = 20000
) (
    output logic done_o  // this configuration has finished
);
  import dnb_dv_pkg::*;

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned SEGMENT = 500;

  logic                  clk;
  logic                  rst_n;
  logic                  flush;
  logic                  in_valid;
  logic                  in_ready;
  logic [     WIDTH-1:0] in_data;
  logic                  out_valid;
  logic                  out_ready;
  logic [     WIDTH-1:0] out_data;
  logic [COUNT_BITS-1:0] count;

  dnb_sync_fifo #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(CYCLES + 1000),
      .NAME      ("common_sync_fifo")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done_o)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  dnb_dv_report             rpt;
  logic         [WIDTH-1:0] model_q       [$];
  int unsigned              in_pct;
  int unsigned              out_pct;
  int unsigned              n_writes;
  int unsigned              n_reads;
  int unsigned              n_flushes;
  int unsigned              n_full_cycles;
  int unsigned              n_full_wr_rd;

  // Compare the DUT's outputs with the model for the cycle that ends at this edge, then apply
  // the cycle's transfers to the model.
  task automatic check_cycle();
    int unsigned             size;
    bit                      full;
    bit                      wr;
    bit                      rd;
    logic        [WIDTH-1:0] exp_data;
    size = model_q.size();
    full = (size == DEPTH);
    rpt.check(int'(count) == size, $sformatf("count_o=%0d, model holds %0d", count, size));
    if (FALL_THROUGH == 0) begin
      rpt.check(in_ready == !full, $sformatf(
                "in_ready_o=%0b with %0d of %0d words", in_ready, size, DEPTH));
      rpt.check(out_valid == (size != 0), $sformatf(
                "out_valid_o=%0b with %0d words", out_valid, size));
    end else begin
      if (!full) begin
        rpt.check(in_ready, $sformatf("in_ready_o low with %0d of %0d words", size, DEPTH));
      end else begin
        rpt.check(!in_ready || (out_valid && out_ready),
                  "in_ready_o high while full and not read in the same cycle");
      end
      rpt.check(out_valid == (size != 0 || in_valid), $sformatf(
                "out_valid_o=%0b with %0d words, in_valid_i=%0b", out_valid, size, in_valid));
    end
    wr = in_valid && in_ready;
    rd = out_valid && out_ready;
    if (full) n_full_cycles++;
    if (full && wr && rd) n_full_wr_rd++;
    if (out_valid) begin
      exp_data = (size != 0) ? model_q[0] : in_data;
      rpt.check(out_data == exp_data, $sformatf("out_data_o=%h, expected %h", out_data, exp_data));
    end
    if (rd && size != 0) void'(model_q.pop_front());
    if (wr && !(rd && size == 0)) model_q.push_back(in_data);
    if (wr) n_writes++;
    if (rd) n_reads++;
    if (model_q.size() > DEPTH) begin
      rpt.error($sformatf("FIFO accepted word beyond DEPTH=%0d", DEPTH));
      void'(model_q.pop_back());
    end
  endtask

  initial begin
    int unsigned cyc;
    bit          holding;
    rpt = new($sformatf("sync_fifo DEPTH=%0d FALL_THROUGH=%0d", DEPTH, FALL_THROUGH));
    done_o = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    in_pct = 50;
    out_pct = 50;
    n_writes = 0;
    n_reads = 0;
    n_flushes = 0;
    n_full_cycles = 0;
    n_full_wr_rd = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (cyc = 0; cyc < CYCLES; cyc++) begin
      @(posedge clk);
      if (rst_n) begin
        check_cycle();
        if (flush) model_q.delete();
      end else begin
        model_q.delete();
      end
      // Traffic rates change every segment: slow, fast, full speed, one side stalled.
      if (cyc % SEGMENT == 0) begin
        in_pct  = $urandom_range(4, 0) * 25;
        out_pct = $urandom_range(4, 0) * 25;
      end
      holding = in_valid && !in_ready && rst_n && !flush;
      if (cyc == CYCLES / 2 || cyc == CYCLES / 2 + 1 || cyc == CYCLES / 2 + 2) begin
        // Reset under traffic: the source is reset together with the FIFO.
        rst_n <= 1'b0;
        flush <= 1'b0;
        in_valid <= 1'b0;
        out_ready <= 1'b0;
      end else if (!holding && $urandom_range(199, 0) == 0) begin
        rst_n <= 1'b1;
        flush <= 1'b1;
        in_valid <= 1'b0;
        out_ready <= 1'b0;
        n_flushes++;
      end else begin
        rst_n <= 1'b1;
        flush <= 1'b0;
        if (!holding) begin
          in_valid <= ($urandom_range(99, 0) < in_pct);
          in_data  <= WIDTH'({$urandom, $urandom, $urandom});
        end
        out_ready <= ($urandom_range(99, 0) < out_pct);
      end
    end
    in_valid <= 1'b0;
    flush <= 1'b0;
    rst_n <= 1'b1;
    rpt.check(n_writes > CYCLES / 8, $sformatf("too few writes: %0d", n_writes));
    rpt.check(n_flushes > 0, "no flush was driven");
    rpt.check(n_full_cycles > 0, "the FIFO was never full");
    rpt.info($sformatf(
             "writes=%0d reads=%0d flushes=%0d full cycles=%0d write+read when full=%0d",
             n_writes,
             n_reads,
             n_flushes,
             n_full_cycles,
             n_full_wr_rd
             ));
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
