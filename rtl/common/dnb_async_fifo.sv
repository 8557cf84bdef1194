// dnb_async_fifo: gray-pointer asynchronous FIFO between two unrelated clocks.
//
// Function: DEPTH words of WIDTH bits in dnb_tech_ram_2p_2clk (written on wr_clk_i, registered
//   read on rd_clk_i: the platform's two-clock register files in synthesis), read ahead into a
//   two-word fall-through stage: the storage's read register, which holds its word until the
//   next read, and one skid register. Binary and gray pointers carry one extra wrap bit; the
//   gray pointers cross through dnb_tech_sync. The write side's full flag is registered from
//   the synchronized read pointer; the read side issues a storage read when the synchronized
//   write pointer is ahead of its read pointer and the stage has room (words held below two),
//   so the read address and enable come from registers and a pointer compare only.
// Latency: first word STAGES+1 to STAGES+2 read cycles after the write (the storage read takes
//   the cycle a registered empty flag would); freed space seen by the write side STAGES+1 to
//   STAGES+2 write cycles after the read is issued. One word per cycle each side. Capacity
//   DEPTH words in storage plus up to two in the stage.
// Handshakes: valid/ready on both sides; rd_valid_o and rd_data_o hold until rd_ready_i.
// Reset: each side publishes its reset to the other through dnb_tech_sync. A side is cleared
//   (pointers zero, stage emptied, no transfer) while it is in reset or sees the other side in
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
  logic rd_pop;
  logic inflight_q;  // storage_rdata holds a word read from the storage and not yet taken
  logic skid_valid_q;  // the skid register holds the oldest word
  logic [1:0] stage_count;  // words in the skid register (0 or 1)
  logic [1:0] stage_words;  // words in the stage: the skid register and storage_rdata
  logic [WIDTH-1:0] storage_rdata;
  logic [WIDTH-1:0] skid_q;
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
  // Stage: the storage's read register holds the last word read until the next read, so it is
  // the stage's younger entry (inflight_q: its word is not yet taken) and one skid register of
  // WIDTH bits is the older one. A read is issued only while the stage holds at most one word;
  // when it lands over a word not yet taken, that word moves to the skid register in the same
  // edge (the skid register is then empty: the stage held one word). The issue rule uses
  // registers only, so rd_ready_i never reaches the storage's enable or address.
  // ---------------------------------------------------------------------------------------
  assign stage_count = 2'(skid_valid_q);
  assign stage_words = stage_count + 2'(inflight_q);
  assign rd_issue = !rd_clear && (rd_gray_q != wr_gray_sync_rd) && (stage_words < 2'd2);
  assign rd_bin_next = rd_bin_q + ptr_t'(rd_issue);
  assign rd_gray_next = bin_to_gray(rd_bin_next);
  // The oldest word leaves: the skid register's, else the storage's read register's.
  assign rd_pop = rd_valid_o && rd_ready_i;

  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= rd_gray_next;
    end
  end

  // Stage occupancy. A word on storage_rdata stays until it is taken; one taken from the skid
  // register leaves storage_rdata's word in place. A read landing while storage_rdata's word
  // is neither taken nor in the skid register moves that word to the skid register.
  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      inflight_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      inflight_q   <= rd_issue || (inflight_q && !(rd_pop && !skid_valid_q));
      skid_valid_q <= skid_valid_q ? !rd_pop : (rd_issue && inflight_q && !rd_pop);
    end
  end

  // The skid register loads storage_rdata whenever a read lands over a word still held there
  // (from registers only: if that word is taken in the same cycle, the copy is left invalid).
  dnb_tech_reg_en #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk_i(rd_clk_i),
      .en_i (rd_issue && inflight_q),
      .d_i  (storage_rdata),
      .q_o  (skid_q)
  );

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

  assign rd_valid_o = (skid_valid_q || inflight_q) && rd_rst_ni && !rd_clear;
  assign rd_data_o  = skid_valid_q ? skid_q : storage_rdata;

endmodule
