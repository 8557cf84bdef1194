// dnb_async_fifo: gray-pointer asynchronous FIFO between two unrelated clocks.
//
// Function: DEPTH words of WIDTH bits in dnb_tech_ram_2p_2clk (written on wr_clk_i, registered
//   read on rd_clk_i: the platform's two-clock register files in synthesis), read ahead into a
//   two-word fall-through stage on the read side, so rd_data_o is valid with rd_valid_o. Binary
//   and gray pointers carry one extra wrap bit; the gray pointers cross through dnb_tech_sync.
//   The write side's full flag is registered from the synchronized read pointer; the read side
//   issues a storage read when the synchronized write pointer is ahead of its read pointer and
//   the stage has room for the word (stage words plus the read in flight below two), so the
//   read address and enable come from registers and a pointer compare only.
// Latency: first word STAGES+1 to STAGES+2 read cycles after the write (the storage read takes
//   the cycle a registered empty flag would); freed space seen by the write side STAGES+1 to
//   STAGES+2 write cycles after the read is issued. One word per cycle each side. Capacity
//   DEPTH words in storage plus up to two in the stage.
// Handshakes: valid/ready on both sides; rd_valid_o and rd_data_o hold until rd_ready_i.
// Reset: each side publishes its reset to the other through dnb_tech_sync. A side is cleared
//   (pointers zero, stage flushed, no transfer) while it is in reset or sees the other side in
//   reset, so the FIFO is empty and refuses writes during a reset on either side and leaves it
//   empty. Both resets come from one source held for STAGES+2 cycles of the slower clock.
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

  localparam int unsigned StageDepth = 2;
  localparam int unsigned StageBits = $clog2(StageDepth + 1);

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
  logic rd_issue;
  logic inflight_q;  // a storage read issued last cycle: its word is on storage_rdata
  logic stage_valid;
  logic stage_ready;
  logic stage_in_ready;
  logic [StageBits-1:0] stage_count;
  logic [WIDTH-1:0] storage_rdata;
  ptr_t rd_bin_q;
  ptr_t rd_bin_next;
  ptr_t rd_gray_q;
  ptr_t rd_gray_next;
  ptr_t wr_gray_sync_rd;

  // ---------------------------------------------------------------------------------------
  // Reset exchange. Each side registers its own reset; the registered copy is what crosses,
  // and it also starts this side's clear one cycle later, so the other side sees the reset no
  // later than the pointer change it causes. Both ports are gated by the published reset, so
  // the other side never acts on a pointer sampled mid-clear.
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

  // Storage: written at the write pointer; the read side reads at its read pointer.
  dnb_tech_ram_2p_2clk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_storage (
      .wr_clk_i(wr_clk_i),
      .we_i    (wr_push),
      .waddr_i (wr_bin_q[AddrBits-1:0]),
      .wdata_i (wr_data_i),
      .rd_clk_i(rd_clk_i),
      .re_i    (rd_issue),
      .raddr_i (rd_bin_q[AddrBits-1:0]),
      .rdata_o (storage_rdata)
  );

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
  // Read side. The read pointer counts storage reads issued: a word leaves the storage (and
  // its place is offered back to the write side) when it is read into the stage.
  // ---------------------------------------------------------------------------------------
  // Room for one more word in the stage once the read in flight has landed.
  assign rd_issue = !rd_clear && (rd_gray_q != wr_gray_sync_rd) &&
                    ((StageBits + 1)'(stage_count) + (StageBits + 1)'(inflight_q) <
                     (StageBits + 1)'(StageDepth));
  assign rd_bin_next = rd_bin_q + ptr_t'(rd_issue);
  assign rd_gray_next = bin_to_gray(rd_bin_next);

  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      rd_bin_q   <= '0;
      rd_gray_q  <= '0;
      inflight_q <= 1'b0;
    end else begin
      rd_bin_q   <= rd_bin_next;
      rd_gray_q  <= rd_gray_next;
      inflight_q <= rd_issue;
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

  // The issue rule keeps the stage from overflowing, so stage_in_ready is high whenever a
  // read lands (dnb_sync_fifo's checker asserts no write while not ready).
  dnb_sync_fifo #(
      .WIDTH       (WIDTH),
      .DEPTH       (StageDepth),
      .FALL_THROUGH(1'b1)
  ) u_stage (
      .clk_i      (rd_clk_i),
      .rst_ni     (rd_rst_ni),
      .flush_i    (rd_clear),
      .in_valid_i (inflight_q),
      .in_ready_o (stage_in_ready),
      .in_data_i  (storage_rdata),
      .out_valid_o(stage_valid),
      .out_ready_i(stage_ready),
      .out_data_o (rd_data_o),
      .count_o    (stage_count)
  );

  assign rd_valid_o  = stage_valid && rd_rst_ni && !rd_clear;
  assign stage_ready = rd_ready_i && rd_rst_ni && !rd_clear;

  logic unused_stage_in_ready;
  assign unused_stage_in_ready = stage_in_ready;

endmodule
