// dnb_async_fifo: gray-pointer asynchronous FIFO between two unrelated clocks.
//
// Function: DEPTH words of WIDTH bits in a flop array written on wr_clk_i and read
//   combinationally at the read pointer (first-word fall-through: rd_data_o is valid with
//   rd_valid_o). Binary and gray pointers carry one extra wrap bit; the gray pointers cross
//   through dnb_tech_sync, and full (write side) and empty (read side) are registered flags
//   computed from the registered gray pointers only.
// Latency: first word STAGES+1 to STAGES+2 read cycles after the write; freed space seen by the
//   write side STAGES+1 to STAGES+2 write cycles after the read. One word per cycle each side.
// Handshakes: valid/ready on both sides; rd_valid_o and rd_data_o hold until rd_ready_i.
// Reset: each side publishes its reset to the other through dnb_tech_sync. A side is cleared
//   (pointers zero, no transfer) while it is in reset or sees the other side in reset, so the
//   FIFO is empty and refuses writes during a reset on either side and leaves it empty. The
//   published reset changes one cycle before that side's pointer is cleared, and both ports
//   are gated by it, so the other side never acts on a pointer sampled mid-clear. Both resets
//   come from one source (two dnb_reset_sync) held for STAGES+2 cycles of the slower clock.
module dnb_async_fifo #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned DEPTH       = 8,
    parameter int unsigned SYNC_STAGES = 2
) (
    // Write side
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [WIDTH-1:0] wr_data_i,
    // Read side
    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [WIDTH-1:0] rd_data_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_async_fifo: WIDTH must be at least 1");
  end
  if ((DEPTH < 4) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_chk_depth
    $error("dnb_async_fifo: DEPTH must be a power of two, at least 4");
  end
  if (SYNC_STAGES < 2) begin : g_chk_stages
    $error("dnb_async_fifo: SYNC_STAGES must be at least 2");
  end

  localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  // Pointer width: address plus the wrap bit that tells full from empty.
  localparam int unsigned PtrBits = AddrBits + 1;

  typedef logic [PtrBits-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write domain
  logic wr_rst_q;
  logic rd_rst_seen_wr;
  logic wr_clear;
  logic wr_push;
  ptr_t wr_bin_q;
  ptr_t wr_bin_next;
  ptr_t wr_gray_q;
  ptr_t wr_gray_next;
  ptr_t rd_gray_sync_wr;
  ptr_t wr_full_pattern;
  logic wr_ready_q;

  // Read domain
  logic rd_rst_q;
  logic wr_rst_seen_rd;
  logic rd_clear;
  logic rd_pop;
  ptr_t rd_bin_q;
  ptr_t rd_bin_next;
  ptr_t rd_gray_q;
  ptr_t rd_gray_next;
  ptr_t wr_gray_sync_rd;
  logic rd_valid_q;

  // ---------------------------------------------------------------------------------------
  // Reset exchange. Each side registers its own reset; the registered copy is what crosses,
  // and it also starts this side's clear one cycle later, so the other side sees the reset no
  // later than the pointer change it causes.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge wr_clk_i) begin
    wr_rst_q <= wr_rst_ni;
  end

  always_ff @(posedge rd_clk_i) begin
    rd_rst_q <= rd_rst_ni;
  end

  dnb_tech_sync #(
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_rd_rst (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_rst_q),
      .q_o   (rd_rst_seen_wr)
  );

  dnb_tech_sync #(
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_wr_rst (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_rst_q),
      .q_o   (wr_rst_seen_rd)
  );

  assign wr_clear     = !wr_rst_q || !rd_rst_seen_wr;
  assign rd_clear     = !rd_rst_q || !wr_rst_seen_rd;

  // ---------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------
  assign wr_ready_o   = wr_ready_q && wr_rst_ni && !wr_clear;
  assign wr_push      = wr_valid_i && wr_ready_o;
  assign wr_bin_next  = wr_bin_q + ptr_t'(wr_push);
  assign wr_gray_next = bin_to_gray(wr_bin_next);

  always_ff @(posedge wr_clk_i) begin
    if (wr_clear) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_gray_next;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      mem_q[wr_bin_q[AddrBits-1:0]] <= wr_data_i;
    end
  end

  for (genvar bit_idx = 0; bit_idx < PtrBits; bit_idx++) begin : g_sync_rd_ptr
    dnb_tech_sync #(
        .STAGES     (SYNC_STAGES),
        .RESET_VALUE(1'b0)
    ) u_sync (
        .clk_i (wr_clk_i),
        .rst_ni(!wr_clear),
        .d_i   (rd_gray_q[bit_idx]),
        .q_o   (rd_gray_sync_wr[bit_idx])
    );
  end

  // Full when the write pointer is one lap ahead: in gray code the two upper bits differ
  // and the others are equal.
  assign wr_full_pattern = {~rd_gray_sync_wr[PtrBits-1-:2], rd_gray_sync_wr[PtrBits-3:0]};

  always_ff @(posedge wr_clk_i) begin
    if (wr_clear) begin
      wr_ready_q <= 1'b0;
    end else begin
      wr_ready_q <= (wr_gray_next != wr_full_pattern);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------
  assign rd_valid_o   = rd_valid_q && rd_rst_ni && !rd_clear;
  assign rd_pop       = rd_valid_o && rd_ready_i;
  assign rd_bin_next  = rd_bin_q + ptr_t'(rd_pop);
  assign rd_gray_next = bin_to_gray(rd_bin_next);
  assign rd_data_o    = mem_q[rd_bin_q[AddrBits-1:0]];

  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= rd_gray_next;
    end
  end

  for (genvar bit_idx = 0; bit_idx < PtrBits; bit_idx++) begin : g_sync_wr_ptr
    dnb_tech_sync #(
        .STAGES     (SYNC_STAGES),
        .RESET_VALUE(1'b0)
    ) u_sync (
        .clk_i (rd_clk_i),
        .rst_ni(!rd_clear),
        .d_i   (wr_gray_q[bit_idx]),
        .q_o   (wr_gray_sync_rd[bit_idx])
    );
  end

  // Empty when the pointers are equal, including the wrap bit.
  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= (rd_gray_next != wr_gray_sync_rd);
    end
  end

endmodule
