// One configuration of the asynchronous FIFO test (dnb_async_fifo) between unrelated clocks.
// Both sides are reset from one source reset through a dnb_reset_sync per side; the source reset
// is asserted at random times during traffic. Each word carries the write side's reset count
// (epoch) and a sequence number within the epoch. Checked on the read side: every word read is
// the oldest word still owed, so none is lost, duplicated or reordered, except that words of an
// earlier epoch may be lost across a reset; no word of an epoch older than the read side's
// latest reset is read; rd_valid_o is low and wr_ready_o is low during the own side's reset;
// rd_valid_o holds with stable data until rd_ready_i outside reset; after the final drain every
// word written since the last reset has been read. Phases: random valid and ready with changing
// rates and resets, then both sides at full rate (the slower side must move one word per cycle
// when CHECK_RATE is set), then a drain. RD_RST_STAGES lets the read side enter and leave reset
// later than the write side.
module tb_async_fifo_bench #(
    parameter int unsigned DEPTH         = 8,
    parameter int unsigned SYNC_STAGES   = 2,
    parameter int unsigned WR_HALF_PS    = 1000,
    parameter int unsigned RD_HALF_PS    = 5000,
    parameter int unsigned RD_OFFSET_PS  = 1237,
    parameter bit          CHECK_RATE    = 1'b0,
    parameter int unsigned RD_RST_STAGES = 2,
    parameter int unsigned RESETS        = 6,
    parameter int unsigned RANDOM_CYCLES = 4000
) (
    output logic done_o  // this configuration has finished
);
  import dnb_dv_pkg::*;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned RST_STAGES = 2;
  localparam int unsigned MAX_RST_STAGES =
      (RD_RST_STAGES > RST_STAGES) ? RD_RST_STAGES : RST_STAGES;
  localparam int unsigned SLOW_PS = 2 * ((WR_HALF_PS > RD_HALF_PS) ? WR_HALF_PS : RD_HALF_PS);
  localparam bit WR_IS_SLOW = (WR_HALF_PS > RD_HALF_PS);
  localparam int unsigned STREAM_WARMUP = 50;
  localparam int unsigned STREAM_WINDOW = 200;
  localparam int unsigned SEGMENT = 300;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_RANDOM,
    PH_STREAM,
    PH_DRAIN
  } phase_e;

  logic             wr_clk;
  logic             rd_clk;
  logic             rst_src_n;
  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;

  dnb_reset_sync #(
      .STAGES(RST_STAGES)
  ) u_wr_reset_sync (
      .clk_i (wr_clk),
      .rst_ni(rst_src_n),
      .rst_no(wr_rst_n)
  );

  dnb_reset_sync #(
      .STAGES(RD_RST_STAGES)
  ) u_rd_reset_sync (
      .clk_i (rd_clk),
      .rst_ni(rst_src_n),
      .rst_no(rd_rst_n)
  );

  dnb_async_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_dut (
      .wr_clk_i  (wr_clk),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .rd_clk_i  (rd_clk),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data)
  );

  initial begin
    wr_clk = 1'b0;
    forever #(WR_HALF_PS * 1ps) wr_clk = ~wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #(RD_OFFSET_PS * 1ps);
    forever #(RD_HALF_PS * 1ps) rd_clk = ~rd_clk;
  end

  // The watchdog counts cycles of the faster clock.
  localparam int unsigned FAST_PER_SLOW = SLOW_PS / (2 * ((WR_HALF_PS < RD_HALF_PS) ?
                                                          WR_HALF_PS : RD_HALF_PS)) + 1;
  dnb_dv_watchdog #(
      .MAX_CYCLES((RANDOM_CYCLES + RESETS * 20 + 1200) * FAST_PER_SLOW),
      .NAME      ("common_async_fifo")
  ) u_watchdog (
      .clk_i (WR_IS_SLOW ? rd_clk : wr_clk),
      .done_i(done_o)
  );

  dnb_dv_report             rpt;
  phase_e                   phase;
  // Set when the first source reset ends; reset entries are counted from then on, as the reset
  // synchronizers may pass several pulses while they leave their random initial state.
  bit                       armed;
  // Words accepted by the write side and not yet read, oldest first.
  logic         [WIDTH-1:0] owed_q           [$];
  int unsigned              wr_epoch;
  int unsigned              wr_seq;
  bit                       wr_in_reset;
  int unsigned              wr_rst_cycles;
  int unsigned              wr_pct;
  int unsigned              wr_cycle;
  int unsigned              rd_min_epoch;
  bit                       rd_in_reset;
  int unsigned              rd_rst_cycles;
  int unsigned              rd_pct;
  int unsigned              rd_cycle;
  int unsigned              rd_quiet;
  logic                     prev_stall;
  logic         [WIDTH-1:0] prev_data;
  int unsigned              n_writes;
  int unsigned              n_reads;
  int unsigned              n_lost_at_reset;
  int unsigned              wr_stream_cycles;
  int unsigned              wr_stream_moves;
  int unsigned              rd_stream_cycles;
  int unsigned              rd_stream_moves;

  function automatic logic [WIDTH-1:0] make_word(logic [7:0] epoch, logic [23:0] seq);
    return {epoch, seq};
  endfunction

  // Check one word read against the words owed.
  task automatic check_read(input logic [WIDTH-1:0] word);
    int unsigned epoch;
    int found;
    epoch = int'(word[WIDTH-1-:8]);
    if (epoch < rd_min_epoch) begin
      rpt.error($sformatf(
                "word %h (epoch %0d) from before the read side's reset %0d was read",
                word,
                epoch,
                rd_min_epoch
                ));
      return;
    end
    // Words of earlier epochs still owed were lost across a reset, which is allowed.
    while (owed_q.size() != 0 && int'(owed_q[0][WIDTH-1-:8]) < epoch) begin
      void'(owed_q.pop_front());
      n_lost_at_reset++;
    end
    if (owed_q.size() != 0 && owed_q[0] == word) begin
      rpt.check(1'b1, "word in order");
      void'(owed_q.pop_front());
      return;
    end
    found = -1;
    for (int i = 0; i < owed_q.size(); i++) begin
      if (owed_q[i] == word) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      rpt.error($sformatf(
                "word %h read but not owed (duplicate or never written), next owed %h",
                word,
                (owed_q.size() != 0) ? owed_q[0] : 'x
                ));
    end else begin
      rpt.error($sformatf(
                "word %h read, but %0d older words were skipped (first %h)", word, found, owed_q[0]
                ));
      for (int i = 0; i <= found; i++) void'(owed_q.pop_front());
    end
  endtask

  // Write side: offers numbered words, holds each until wr_ready_o.
  always begin
    @(posedge wr_clk);
    if (!wr_rst_n) begin
      if (!wr_in_reset && armed) begin
        wr_epoch++;
        wr_seq = 0;
        wr_rst_cycles = 0;
      end
      wr_in_reset = 1'b1;
      // From the second cycle of reset the DUT has seen its reset.
      if (wr_rst_cycles >= 1) rpt.check(!wr_ready, "wr_ready_o high during write-side reset");
      wr_rst_cycles++;
      wr_valid <= 1'b0;
    end else begin
      wr_in_reset = 1'b0;
      if (wr_epoch > 0) begin
        wr_cycle++;
        if (wr_valid && wr_ready) begin
          owed_q.push_back(wr_data);
          wr_seq++;
          n_writes++;
        end
        if (phase == PH_STREAM) begin
          wr_stream_cycles++;
          if (wr_stream_cycles > STREAM_WARMUP && wr_stream_cycles <= STREAM_WARMUP + STREAM_WINDOW
              && wr_valid && wr_ready) begin
            wr_stream_moves++;
          end
        end
        if (wr_cycle % SEGMENT == 0) wr_pct = $urandom_range(4, 1) * 25;
        if (!wr_valid || wr_ready) begin
          case (phase)
            PH_RANDOM: wr_valid <= ($urandom_range(99, 0) < wr_pct);
            PH_STREAM: wr_valid <= 1'b1;
            default:   wr_valid <= 1'b0;
          endcase
          wr_data <= make_word(8'(wr_epoch), 24'(wr_seq));
        end
      end
    end
  end

  // Read side: random backpressure, checks every word.
  always begin
    @(posedge rd_clk);
    if (!rst_src_n || !wr_rst_n || !rd_rst_n) rd_quiet = 8;
    else if (rd_quiet != 0) rd_quiet--;
    if (!rd_rst_n) begin
      if (!rd_in_reset && armed) begin
        rd_min_epoch++;
        rd_rst_cycles = 0;
      end
      rd_in_reset = 1'b1;
      if (rd_rst_cycles >= 1) rpt.check(!rd_valid, "rd_valid_o high during read-side reset");
      rd_rst_cycles++;
      prev_stall = 1'b0;
      rd_ready <= ($urandom_range(1, 0) == 0);
    end else begin
      rd_in_reset = 1'b0;
      if (rd_min_epoch > 0) begin
        rd_cycle++;
        if (prev_stall && rd_quiet == 0) begin
          rpt.check(rd_valid, "rd_valid_o dropped before rd_ready_i");
          rpt.check(rd_data == prev_data, $sformatf(
                    "rd_data_o changed from %h to %h while stalled", prev_data, rd_data));
        end
        if (rd_valid && rd_ready) begin
          check_read(rd_data);
          n_reads++;
        end
        if (phase == PH_STREAM) begin
          rd_stream_cycles++;
          if (rd_stream_cycles > STREAM_WARMUP && rd_stream_cycles <= STREAM_WARMUP + STREAM_WINDOW
              && rd_valid && rd_ready) begin
            rd_stream_moves++;
          end
        end
        prev_stall = rd_valid && !rd_ready;
        prev_data  = rd_data;
        if (rd_cycle % SEGMENT == 0) rd_pct = $urandom_range(4, 1) * 25;
        case (phase)
          PH_RANDOM: rd_ready <= ($urandom_range(99, 0) < rd_pct);
          PH_IDLE:   rd_ready <= 1'b0;
          default:   rd_ready <= 1'b1;
        endcase
      end
    end
  end

  // Phase and reset control, timed in periods of the slower clock, not aligned to either clock.
  // Half periods and offsets are even, so every clock edge falls on an even picosecond; the
  // source reset changes on an odd one, never in the same time step as a clock edge.
  initial begin
    int unsigned gap;
    int unsigned wait_cycles;
    rpt = new(
        $sformatf(
            "async_fifo DEPTH=%0d SYNC_STAGES=%0d wr %0dps rd %0dps",
            DEPTH,
            SYNC_STAGES,
            2 * WR_HALF_PS,
            2 * RD_HALF_PS
        )
    );
    done_o = 1'b0;
    phase = PH_IDLE;
    rst_src_n = 1'b0;
    wr_valid = 1'b0;
    wr_data = '0;
    rd_ready = 1'b0;
    wr_epoch = 0;
    wr_seq = 0;
    wr_in_reset = 1'b0;
    wr_rst_cycles = 0;
    wr_pct = 50;
    wr_cycle = 0;
    rd_min_epoch = 0;
    rd_in_reset = 1'b0;
    rd_rst_cycles = 0;
    rd_pct = 50;
    rd_cycle = 0;
    rd_quiet = 8;
    prev_stall = 1'b0;
    prev_data = '0;
    n_writes = 0;
    n_reads = 0;
    n_lost_at_reset = 0;
    wr_stream_cycles = 0;
    wr_stream_moves = 0;
    rd_stream_cycles = 0;
    rd_stream_moves = 0;
    armed = 1'b0;
    #((8 * SLOW_PS + 311) * 1ps);
    // Both sides are in reset now: the first epoch starts with this release.
    wr_epoch = 1;
    wr_seq = 0;
    wr_in_reset = 1'b1;
    wr_rst_cycles = 2;
    rd_min_epoch = 1;
    rd_in_reset = 1'b1;
    rd_rst_cycles = 2;
    armed = 1'b1;
    rst_src_n = 1'b1;
    phase = PH_RANDOM;
    for (int unsigned r = 0; r < RESETS; r++) begin
      gap = $urandom_range(RANDOM_CYCLES / RESETS, RANDOM_CYCLES / (2 * RESETS));
      repeat (gap) #(SLOW_PS * 1ps);
      repeat ($urandom_range(99, 1)) #((SLOW_PS / 100) * 1ps);
      if ($time % 2 == 0) #1ps;
      rst_src_n = 1'b0;
      // Held for more than STAGES+2 cycles of the slower clock.
      #(((MAX_RST_STAGES + 4) * SLOW_PS) * 1ps);
      repeat ($urandom_range(99, 1)) #((SLOW_PS / 100) * 1ps);
      if ($time % 2 == 0) #1ps;
      rst_src_n = 1'b1;
    end
    #((RANDOM_CYCLES / (2 * RESETS) * SLOW_PS) * 1ps);
    phase = PH_STREAM;
    #(((STREAM_WARMUP + STREAM_WINDOW + 20) * SLOW_PS) * 1ps);
    phase = PH_DRAIN;
    wait_cycles = 0;
    while ((owed_q.size() != 0 || wr_valid) && wait_cycles < 20 * DEPTH + 100) begin
      #(SLOW_PS * 1ps);
      wait_cycles++;
    end
    #((20 * SLOW_PS) * 1ps);
    rpt.check(owed_q.size() == 0, $sformatf(
              "%0d words written since the last reset never read", owed_q.size()));
    rpt.check(!rd_valid, "rd_valid_o high after the drain");
    rpt.check(n_reads > RANDOM_CYCLES / 4, $sformatf("too few words read: %0d", n_reads));
    rpt.check(rd_min_epoch == RESETS + 1 && wr_epoch == RESETS + 1, $sformatf(
              "resets seen: write side %0d, read side %0d, expected %0d",
              wr_epoch,
              rd_min_epoch,
              RESETS + 1
              ));
    $display("MEASURED common_async_fifo DEPTH=%0d wr=%0dps rd=%0dps words in %0d cycles: %s",
             DEPTH, 2 * WR_HALF_PS, 2 * RD_HALF_PS, STREAM_WINDOW,
             $sformatf("write side %0d, read side %0d", wr_stream_moves, rd_stream_moves));
    if (CHECK_RATE) begin
      if (WR_IS_SLOW) begin
        rpt.check(wr_stream_moves == STREAM_WINDOW, $sformatf(
                  "write side (slower) moved %0d words in %0d cycles at full rate",
                  wr_stream_moves,
                  STREAM_WINDOW
                  ));
      end else begin
        rpt.check(rd_stream_moves == STREAM_WINDOW, $sformatf(
                  "read side (slower) moved %0d words in %0d cycles at full rate",
                  rd_stream_moves,
                  STREAM_WINDOW
                  ));
      end
    end
    rpt.info($sformatf(
             "words written=%0d read=%0d lost across resets=%0d", n_writes, n_reads, n_lost_at_reset
             ));
    rpt.summary();
    done_o = 1'b1;
  end
endmodule
