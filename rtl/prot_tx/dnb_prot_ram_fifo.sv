// dnb_prot_ram_fifo: synchronous FIFO over dnb_tech_ram_2p with a two-word output stage.
//
// Function: DEPTH words in a two-port RAM. Words are read ahead of demand into a two-entry
//   fall-through dnb_sync_fifo, so the RAM's one-cycle read latency costs no throughput.
//   While the RAM holds nothing, a written word goes to a direct register instead and lands in
//   the stage in the next cycle, so an empty FIFO costs one cycle, not the RAM's two. A RAM
//   read or a direct word is started only when the stage has room for it (stage words plus
//   the word in flight below two), so no word is ever dropped.
// Latency: a word written into an empty FIFO in cycle t is on out_data_o in cycle t+1 (direct
//   register); behind words in the RAM, in cycle t+2 at the earliest (t+1: the RAM count shows
//   it and the read is issued; t+2: the read data passes the fall-through stage).
// Throughput: one write and one read per cycle. Capacity DEPTH + 2 words.
// Handshakes: valid/ready on both sides; in_ready_o is "RAM not full" from a register;
//   out_valid_o and out_data_o hold until out_ready_i.
// Hazard: the RAM returns the old word for a read and a write of one address in one cycle; a
//   word is counted (and so read) only from the cycle after its write. A direct word and a RAM
//   read never land in one cycle: a RAM read needs a word in the RAM, a direct word none, and
//   a read in flight lands before a direct word started in the same cycle could.
// Reset: synchronous; pointers, counts and the output stage are cleared. The RAM is not reset.
module dnb_prot_ram_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    // Clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Input side
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    // Output side
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  if (!((DEPTH >= 2) && ((DEPTH & (DEPTH - 1)) == 0))) begin : g_chk_depth
    $error("dnb_prot_ram_fifo: DEPTH must be a power of two, at least 2");
  end
  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_prot_ram_fifo: WIDTH must be at least 1");
  end

  localparam int unsigned AddrBits = $clog2(DEPTH);
  localparam int unsigned CountBits = $clog2(DEPTH + 1);
  localparam int unsigned StageDepth = 2;
  localparam int unsigned StageBits = $clog2(StageDepth + 1);

  logic [ AddrBits-1:0] wptr_q;
  logic [ AddrBits-1:0] rptr_q;
  logic [CountBits-1:0] ram_count_q;  // words in the RAM not yet read out
  logic                 full_q;
  logic                 inflight_q;  // a RAM read issued last cycle
  logic                 direct_q;  // a word taken to the direct register last cycle
  logic [    WIDTH-1:0] direct_data_q;
  logic                 room;  // the stage has room for one more word in flight
  logic                 direct;  // the written word goes to the direct register
  logic                 wr_en;
  logic                 rd_en;
  logic [StageBits-1:0] stage_count;
  logic                 stage_in_ready;
  logic [    WIDTH-1:0] ram_rdata;
  logic [CountBits-1:0] ram_count_next;

  assign in_ready_o = !full_q;
  // Room for one more word in the output stage once the word in flight has landed.
  assign room = (StageBits + 1)'(stage_count) + (StageBits + 1)'(inflight_q) +
      (StageBits + 1)'(direct_q) < (StageBits + 1)'(StageDepth);
  assign direct = in_valid_i && !full_q && (ram_count_q == '0) && room;
  assign wr_en = in_valid_i && !full_q && !direct;
  assign rd_en = (ram_count_q != '0) && room;
  assign ram_count_next = ram_count_q + CountBits'(wr_en) - CountBits'(rd_en);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wptr_q      <= '0;
      rptr_q      <= '0;
      ram_count_q <= '0;
      full_q      <= 1'b0;
      inflight_q  <= 1'b0;
      direct_q    <= 1'b0;
    end else begin
      if (wr_en) begin
        wptr_q <= wptr_q + AddrBits'(1);
      end
      if (rd_en) begin
        rptr_q <= rptr_q + AddrBits'(1);
      end
      ram_count_q <= ram_count_next;
      full_q      <= (ram_count_next == CountBits'(DEPTH));
      inflight_q  <= rd_en;
      direct_q    <= direct;
    end
  end

  always_ff @(posedge clk_i) begin
    if (direct) begin
      direct_data_q <= in_data_i;
    end
  end

  dnb_tech_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (wr_en),
      .waddr_i(wptr_q),
      .wdata_i(in_data_i),
      .re_i   (rd_en),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata)
  );

  // The room rule above keeps the stage from overflowing, so stage_in_ready is always high
  // when a word lands (asserted in dnb_sync_fifo's checker as a write only when ready).
  dnb_sync_fifo #(
      .WIDTH       (WIDTH),
      .DEPTH       (StageDepth),
      .FALL_THROUGH(1'b1)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (inflight_q || direct_q),
      .in_ready_o (stage_in_ready),
      .in_data_i  (direct_q ? direct_data_q : ram_rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (stage_count)
  );

  logic unused_stage_ready;
  assign unused_stage_ready = stage_in_ready;

endmodule
