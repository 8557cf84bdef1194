// dnb_sync_fifo: synchronous FIFO of any depth.
//
// Function: DEPTH words of WIDTH bits in a flop array with wrapping read and write pointers
//   and an occupancy counter (count_o). flush_i empties the FIFO, including a word written in
//   the same cycle.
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

  logic [    WIDTH-1:0] mem_q    [DEPTH];
  logic [  PtrBits-1:0] wr_ptr_q;
  logic [  PtrBits-1:0] rd_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 empty;
  logic                 full;
  logic                 bypass;
  logic                 store;
  logic                 unload;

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

  always_ff @(posedge clk_i) begin
    if (store) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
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
