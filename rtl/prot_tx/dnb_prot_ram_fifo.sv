// dnb_prot_ram_fifo: synchronous FIFO over dnb_tech_ram_2p, read ahead into the RAM's read
// register and one holding register.
//
// Function: DEPTH words in a two-port RAM. The head word is in the holding register, or else
//   in the RAM's read register, which keeps its word until the next read: a read is issued
//   when the read register is empty or its word leaves in that cycle, so the RAM's one-cycle
//   read latency costs no throughput. While the FIFO holds nothing else, a written word goes
//   to the holding register instead, so an empty FIFO costs one cycle, not the RAM's two. The
//   holding register's word is always older than the read register's.
// Latency: a word written into an empty FIFO in cycle t is on out_data_o in cycle t+1
//   (holding register); behind words in the RAM, in cycle t+2 at the earliest (t+1: the RAM
//   count shows it and the read is issued; t+2: it is in the read register).
// Throughput: one write and one read per cycle. Capacity DEPTH + 2 words.
// Handshakes: valid/ready on both sides; in_ready_o is "RAM not full" from a register;
//   out_valid_o and out_data_o hold until out_ready_i.
// Timing: out_ready_i reaches the RAM's read and write enables and the holding register's
//   enable in its cycle (a few gates); the RAM's read data passes one multiplexer to out_data_o.
// Hazard: the RAM returns the old word for a read and a write of one address in one cycle; a
//   word is counted (and so read) only from the cycle after its write.
// Reset: synchronous; pointers, counts and both valid flags are cleared. The data are not.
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

  logic [ AddrBits-1:0] wptr_q;
  logic [ AddrBits-1:0] rptr_q;
  logic [CountBits-1:0] ram_count_q;  // words in the RAM not yet read out
  logic                 full_q;
  logic                 hold_valid_q;  // the holding register has a word
  logic                 rd_valid_q;  // the RAM's read register has a word not yet taken
  logic [    WIDTH-1:0] hold_data;
  logic [    WIDTH-1:0] ram_rdata;
  logic                 pop;
  logic                 pop_hold;  // the head leaves from the holding register
  logic                 pop_rd;  // the head leaves from the RAM's read register
  logic                 alone;  // no other word stays behind this cycle outside the RAM
  logic                 direct;  // the written word goes to the holding register
  logic                 wr_en;
  logic                 rd_en;
  logic [CountBits-1:0] ram_count_next;

  assign in_ready_o = !full_q;
  assign out_valid_o = hold_valid_q || rd_valid_q;
  assign out_data_o = hold_valid_q ? hold_data : ram_rdata;
  assign pop = out_valid_o && out_ready_i;
  assign pop_hold = pop && hold_valid_q;
  assign pop_rd = pop && !hold_valid_q;

  // A word may take the holding register only when the FIFO is empty after this cycle's read:
  // the RAM holds nothing and each register is empty or read now (both full: only the
  // holding register's word leaves, the read register's stays ahead of the new word).
  assign alone = (ram_count_q == '0) &&
      ((!hold_valid_q && !rd_valid_q) || (pop && !(hold_valid_q && rd_valid_q)));
  assign direct = in_valid_i && !full_q && alone;
  assign wr_en = in_valid_i && !full_q && !direct;
  // The read register is overwritten only when empty or read in this cycle.
  assign rd_en = (ram_count_q != '0) && (!rd_valid_q || pop_rd);
  assign ram_count_next = ram_count_q + CountBits'(wr_en) - CountBits'(rd_en);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wptr_q      <= '0;
      rptr_q      <= '0;
      ram_count_q <= '0;
      full_q      <= 1'b0;
    end else begin
      if (wr_en) begin
        wptr_q <= wptr_q + AddrBits'(1);
      end
      if (rd_en) begin
        rptr_q <= rptr_q + AddrBits'(1);
      end
      ram_count_q <= ram_count_next;
      full_q      <= (ram_count_next == CountBits'(DEPTH));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      rd_valid_q   <= 1'b0;
    end else begin
      if (direct) begin
        hold_valid_q <= 1'b1;
      end else if (pop_hold) begin
        hold_valid_q <= 1'b0;
      end
      if (rd_en) begin
        rd_valid_q <= 1'b1;
      end else if (pop_rd) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  dnb_tech_reg_en #(
      .WIDTH(WIDTH)
  ) u_hold (
      .clk_i(clk_i),
      .en_i (direct),
      .d_i  (in_data_i),
      .q_o  (hold_data)
  );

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

endmodule
