// Test of dnb_skid_buffer against a two-entry queue model.
// Inputs are driven at the falling clock edge; the outputs are sampled just before and just after
// that change, and must not move, because in_ready_o, out_valid_o and out_data_o come from flops.
// On every rising edge: out_valid_o is high exactly when the model holds a word, out_data_o is the
// oldest word, in_ready_o is high exactly when fewer than two words are held (one cycle latency,
// two entries). Phases: random valid and ready with changing rates, a reset under traffic, then
// out_ready_i held high with a word offered on every cycle, where one word per cycle must pass.
module tb_common_skid_buffer;
  import dnb_dv_pkg::*;

  localparam int unsigned WIDTH = 24;
  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned STREAM_WARMUP = 5;
  localparam int unsigned STREAM_CYCLES = 400;
  localparam int unsigned SEGMENT = 500;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic             done;

  dnb_skid_buffer #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  dnb_dv_watchdog #(
      .MAX_CYCLES(RANDOM_CYCLES + STREAM_CYCLES + 1000),
      .NAME      ("common_skid_buffer")
  ) u_watchdog (
      .clk_i (clk),
      .done_i(done)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  dnb_dv_report rpt;
  // in_ready_o as sampled at the last rising edge: tells whether the offered word was taken.
  logic         in_ready_at_edge;
  always @(posedge clk) in_ready_at_edge <= in_ready;
  logic        [WIDTH-1:0] model_q   [$];
  int unsigned             n_in;
  int unsigned             n_out;
  logic        [WIDTH-1:0] next_word;

  // Checks of the cycle that ends at this rising edge, then the model update.
  task automatic check_cycle();
    int unsigned size;
    size = model_q.size();
    rpt.check(out_valid == (size != 0), $sformatf(
              "out_valid_o=%0b with %0d words held", out_valid, size));
    rpt.check(in_ready == (size < 2), $sformatf("in_ready_o=%0b with %0d words held", in_ready, size
              ));
    if (out_valid && size != 0) begin
      rpt.check(out_data == model_q[0], $sformatf("out_data_o=%h, expected %h", out_data, model_q[0]
                ));
    end
    if (out_valid && out_ready) begin
      n_out++;
      if (size != 0) void'(model_q.pop_front());
      else rpt.error("a word was read from an empty buffer");
    end
    if (in_valid && in_ready) begin
      n_in++;
      model_q.push_back(in_data);
    end
    if (model_q.size() > 2) begin
      rpt.error("more than two words held");
      void'(model_q.pop_back());
    end
  endtask

  // Drive one cycle's inputs at the falling edge and check that no output follows them.
  task automatic drive(input bit valid, input bit ready);
    logic             ready_before;
    logic             valid_before;
    logic [WIDTH-1:0] data_before;
    ready_before = in_ready;
    valid_before = out_valid;
    data_before  = out_data;
    if (!(in_valid && !in_ready_at_edge)) begin
      in_valid = valid;
      if (valid) begin
        in_data   = next_word;
        next_word = next_word + 1'b1;
      end else begin
        in_data = WIDTH'($urandom);
      end
    end
    out_ready = ready;
    #10ps;
    rpt.check(in_ready == ready_before, "in_ready_o changed with the inputs between clock edges");
    rpt.check(out_valid == valid_before, "out_valid_o changed with the inputs between clock edges");
    rpt.check(out_data == data_before, "out_data_o changed with the inputs between clock edges");
  endtask

  initial begin
    int unsigned in_pct;
    int unsigned out_pct;
    int unsigned n_out_start;
    int unsigned n_in_start;
    rpt = new("skid_buffer");
    done = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    n_in = 0;
    n_out = 0;
    next_word = WIDTH'($urandom);
    in_pct = 50;
    out_pct = 50;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < RANDOM_CYCLES; cyc++) begin
      @(posedge clk);
      if (rst_n) check_cycle();
      else model_q.delete();
      if (cyc % SEGMENT == 0) begin
        in_pct  = $urandom_range(4, 0) * 25;
        out_pct = $urandom_range(4, 0) * 25;
      end
      @(negedge clk);
      if (cyc >= RANDOM_CYCLES / 2 && cyc < RANDOM_CYCLES / 2 + 3) begin
        // Reset under traffic; the source is reset with the buffer.
        rst_n = 1'b0;
        in_valid = 1'b0;
        drive(1'b0, 1'b0);
      end else begin
        rst_n = 1'b1;
        drive($urandom_range(99, 0) < in_pct, $urandom_range(99, 0) < out_pct);
      end
    end
    // Sustained throughput: out_ready_i high and a new word on every cycle.
    n_out_start = 0;
    n_in_start  = 0;
    for (int unsigned cyc = 0; cyc < STREAM_WARMUP + STREAM_CYCLES; cyc++) begin
      @(posedge clk);
      check_cycle();
      if (cyc == STREAM_WARMUP) begin
        n_out_start = n_out;
        n_in_start  = n_in;
      end
      @(negedge clk);
      drive(1'b1, 1'b1);
    end
    @(posedge clk);
    check_cycle();
    rpt.check(
        n_out - n_out_start == STREAM_CYCLES, $sformatf(
        "%0d words out in %0d cycles with out_ready_i high", n_out - n_out_start, STREAM_CYCLES));
    rpt.check(n_in - n_in_start == STREAM_CYCLES, $sformatf(
              "%0d words in in %0d cycles with out_ready_i high", n_in - n_in_start, STREAM_CYCLES
              ));
    $display("MEASURED common_skid_buffer throughput %0d words in %0d cycles", n_out - n_out_start,
             STREAM_CYCLES);
    rpt.check(n_in > RANDOM_CYCLES / 8, $sformatf("too few words: %0d", n_in));
    rpt.info($sformatf("words in=%0d out=%0d", n_in, n_out));
    rpt.summary();
    done = 1'b1;
    dnb_dv_report::final_report("common_skid_buffer");
    $finish;
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO common_skid_buffer seed=%0d", seed);
  end
endmodule
