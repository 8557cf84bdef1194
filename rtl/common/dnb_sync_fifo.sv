// dnb_sync_fifo: synchronous FIFO of any depth.
//
// Function: DEPTH words of WIDTH bits with wrapping read and write pointers and an occupancy
//   counter (count_o). flush_i empties the FIFO, including a word written in the same cycle.
//   Storage: a flop array, or where dnb_tech_pkg::use_macros says so (always above 4096 bits),
//   dnb_tech_ram_2p (registered read) with a two-word fall-through stage read ahead of demand
//   and a direct register that takes a word straight to the stage while the RAM is empty, so
//   latency and throughput are the same as the flop array's.
// Latency: FALL_THROUGH=0: a word is on out_data_o the cycle after it is written; in_ready_o
//   is "not full" from the registered count only. FALL_THROUGH=1: a word written into an empty
//   FIFO is on out_data_o in the same cycle (it bypasses the array when read at once), and a
//   full FIFO accepts a write in a cycle it is read (in_ready_o = not full or out_ready_i).
// Throughput: one write and one read per cycle.
// Handshakes: valid/ready on both sides; out_valid_o and out_data_o hold until out_ready_i
//   (or flush_i).
// Reset: synchronous; pointers and count go to zero. The array is not reset.
module dnb_sync_fifo #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 4,
    parameter  bit          FALL_THROUGH = 1'b0,
    localparam int unsigned CountBits    = $clog2(DEPTH + 1)
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Synchronous flush
    input  logic                 flush_i,
    // Input side
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [    WIDTH-1:0] in_data_i,
    // Output side
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [    WIDTH-1:0] out_data_o,
    // Occupancy (words held in the array)
    output logic [CountBits-1:0] count_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_sync_fifo: WIDTH must be at least 1");
  end
  if (DEPTH < 1) begin : g_chk_depth
    $error("dnb_sync_fifo: DEPTH must be at least 1");
  end

  localparam int unsigned PtrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrBits-1:0] LastPtr = PtrBits'(DEPTH - 1);
  localparam logic [CountBits-1:0] FullCount = CountBits'(DEPTH);

  // Storage in the RAM wrapper where the wrappers' rule puts it in macros (always above the
  // flow's plain-memory limit); the same choice in simulation, so both run the same logic.
  localparam bit UseRam = dnb_tech_pkg::use_macros(1'b1, WIDTH, DEPTH);

  logic [  PtrBits-1:0] wr_ptr_q;
  logic [  PtrBits-1:0] rd_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 empty;
  logic                 full;
  logic                 bypass;
  logic                 store;
  logic                 unload;

  if (UseRam) begin : g_ram
    localparam int unsigned StageDepth = 2;
    localparam int unsigned StageBits = $clog2(StageDepth + 1);

    logic [CountBits-1:0] ram_count_q;  // words in the RAM not yet read
    logic                 ram_pending_q;  // a RAM read issued last cycle
    logic                 direct_pending_q;  // a word taken straight to the stage last cycle
    logic [    WIDTH-1:0] direct_q;
    logic                 room;
    logic                 direct;
    logic                 ram_we;
    logic                 ram_re;
    logic [    WIDTH-1:0] ram_rdata;
    logic [StageBits-1:0] stage_count;
    logic [    WIDTH-1:0] stage_data;
    logic                 stage_in_ready;
    logic                 stage_valid;

    assign empty = (count_q == '0);
    assign full  = (count_q == FullCount);

    if (FALL_THROUGH) begin : g_fall_through
      assign in_ready_o  = !full || out_ready_i;
      assign out_valid_o = !empty || in_valid_i;
      assign out_data_o  = empty ? in_data_i : stage_data;
      assign bypass      = empty && in_valid_i && out_ready_i;
    end else begin : g_registered
      assign in_ready_o  = !full;
      assign out_valid_o = !empty;
      assign out_data_o  = stage_data;
      assign bypass      = 1'b0;
    end

    assign store = in_valid_i && in_ready_o && !bypass;
    assign unload = out_valid_o && out_ready_i && !empty;

    // Room in the stage for one more word once the word in flight has landed. A stored word
    // goes straight to the stage while the RAM holds nothing (a RAM read in flight lands in
    // this cycle, before the direct word lands in the next, so the order holds); otherwise it
    // goes to the RAM, which is read ahead. The two never land in the same cycle: a RAM read
    // needs a word in the RAM and a direct word needs none.
    assign room = (StageBits + 1)'(stage_count) + (StageBits + 1)'(ram_pending_q) +
        (StageBits + 1)'(direct_pending_q) < (StageBits + 1)'(StageDepth);
    assign direct = store && (ram_count_q == '0) && room && !flush_i;
    // No RAM access in reset: the pointers and counts are not defined before it.
    assign ram_we = rst_ni && store && !direct && !flush_i;
    assign ram_re = rst_ni && (ram_count_q != '0) && room && !flush_i;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        ram_count_q      <= '0;
        ram_pending_q    <= 1'b0;
        direct_pending_q <= 1'b0;
      end else begin
        ram_count_q      <= ram_count_q + CountBits'(ram_we) - CountBits'(ram_re);
        ram_pending_q    <= ram_re;
        direct_pending_q <= direct;
      end
    end

    dnb_tech_reg_en #(
        .WIDTH(WIDTH)
    ) u_direct (
        .clk_i(clk_i),
        .en_i (direct),
        .d_i  (in_data_i),
        .q_o  (direct_q)
    );

    // The RAM spans the pointers' whole range, so a pointer is a valid address even before
    // the first reset (DEPTH need not be a power of two).
    dnb_tech_ram_2p #(
        .WIDTH(WIDTH),
        .DEPTH(1 << PtrBits)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we),
        .waddr_i(wr_ptr_q),
        .wdata_i(in_data_i),
        .re_i   (ram_re),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    // The room rule keeps the stage from overflowing, so stage_in_ready is high whenever a
    // word lands (asserted by this cell's own checker on the stage instance).
    dnb_sync_fifo #(
        .WIDTH       (WIDTH),
        .DEPTH       (StageDepth),
        .FALL_THROUGH(1'b1)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (ram_pending_q || direct_pending_q),
        .in_ready_o (stage_in_ready),
        .in_data_i  (direct_pending_q ? direct_q : ram_rdata),
        .out_valid_o(stage_valid),
        .out_ready_i(unload),
        .out_data_o (stage_data),
        .count_o    (stage_count)
    );

    logic unused_stage;
    assign unused_stage = stage_in_ready ^ stage_valid;

    // RAM pointers: the write pointer moves with RAM writes, the read pointer with RAM reads.
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        wr_ptr_q <= '0;
      end else if (ram_we) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        rd_ptr_q <= '0;
      end else if (ram_re) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    assign empty = (count_q == '0);
    assign full  = (count_q == FullCount);

    if (FALL_THROUGH) begin : g_fall_through
      // A word meeting an empty FIFO and a ready reader passes straight through.
      assign in_ready_o  = !full || out_ready_i;
      assign out_valid_o = !empty || in_valid_i;
      assign out_data_o  = empty ? in_data_i : mem_q[rd_ptr_q];
      assign bypass      = empty && in_valid_i && out_ready_i;
    end else begin : g_registered
      assign in_ready_o  = !full;
      assign out_valid_o = !empty;
      assign out_data_o  = mem_q[rd_ptr_q];
      assign bypass      = 1'b0;
    end

    assign store  = in_valid_i && in_ready_o && !bypass;
    assign unload = out_valid_o && out_ready_i && !empty;

    // One datapath register per word, loaded when the word is written (dnb_tech_reg_en: a
    // gated clock per word in synthesis instead of an enable multiplexer per bit).
    for (genvar w = 0; w < DEPTH; w++) begin : g_word
      dnb_tech_reg_en #(
          .WIDTH(WIDTH)
      ) u_word (
          .clk_i(clk_i),
          .en_i (store && (wr_ptr_q == PtrBits'(w))),
          .d_i  (in_data_i),
          .q_o  (mem_q[w])
      );
    end

    // Pointers wrap at DEPTH-1 by comparison, so DEPTH need not be a power of two.
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        wr_ptr_q <= '0;
      end else if (store) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        rd_ptr_q <= '0;
      end else if (unload) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  // Occupancy: every word held, in the flops or in the RAM, the stage and in flight.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      count_q <= '0;
    end else if (store && !unload) begin
      count_q <= count_q + 1'b1;
    end else if (unload && !store) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign count_o = count_q;

endmodule
