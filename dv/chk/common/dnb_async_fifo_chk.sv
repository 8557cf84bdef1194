// dnb_async_fifo_chk: assertions for dnb_async_fifo, bound from dnb_common_bind.
//
// Checks: write valid held with stable data until ready (connected unit); read valid held with
//   stable data until ready (the cell), except when a reset clears the read side; no write
//   when the storage is full and no read when the FIFO is empty, measured with the actual
//   pointers of both domains (simulation can see both at once) and, on the read side, the
//   words in the read-ahead stage (the skid register and the storage's read register);
//   storage occupancy never above DEPTH; the stage never holds more than two words, and the
//   skid register never more than one; data order on a tracked word (the next word written
//   while none is tracked is read exactly at its write index; both indexes restart when
//   either side is cleared; proved with both clocks free in dv/formal, dnb_async_fifo_fv).
// Latency and handshakes: none; input-only module. The pointer checks are off while either
//   side is cleared by a reset, when the pointers are being zeroed at different times, and all
//   checks start once each side has been reset.
module dnb_async_fifo_chk #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned PtrBits = $clog2(DEPTH) + 1
) (
    // Write side
    input logic               wr_clk_i,
    input logic               wr_rst_ni,
    input logic               wr_valid_i,
    input logic               wr_ready_o,
    input logic [  WIDTH-1:0] wr_data_i,
    // Read side
    input logic               rd_clk_i,
    input logic               rd_rst_ni,
    input logic               rd_valid_o,
    input logic               rd_ready_i,
    input logic [  WIDTH-1:0] rd_data_o,
    // Internal state of the checked FIFO
    input logic               wr_clear,
    input logic               rd_clear,
    input logic [PtrBits-1:0] wr_bin_q,
    input logic [PtrBits-1:0] rd_bin_q,
    // words in the skid register; storage read register holds a word not yet taken
    input logic [        1:0] stage_count,
    input logic               inflight_q
);

  logic [PtrBits-1:0] occupancy;  // words in the storage
  logic [PtrBits+1:0] held;  // words in the storage and in the stage
  logic               pointers_valid;
  logic               wr_reset_seen;
  logic               rd_reset_seen;

  // Nothing is defined before each side has been reset once (a dnb_reset_sync output can be
  // high for its first cycles after power-up), so the checks start after the first reset.
  initial begin
    wr_reset_seen = 1'b0;
    rd_reset_seen = 1'b0;
  end

  always @(posedge wr_clk_i) begin
    if (!wr_rst_ni) begin
      wr_reset_seen <= 1'b1;
    end
  end

  always @(posedge rd_clk_i) begin
    if (!rd_rst_ni) begin
      rd_reset_seen <= 1'b1;
    end
  end

  assign occupancy = wr_bin_q - rd_bin_q;
  assign held = (PtrBits + 2)'(occupancy) + (PtrBits + 2)'(stage_count) +
      (PtrBits + 2)'(inflight_q);
  assign pointers_valid = wr_reset_seen && rd_reset_seen && !wr_clear && !rd_clear;

  a_wr_valid_held :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !wr_reset_seen)
    wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_data_i
  ))
  else $error("dnb_async_fifo: wr_valid_i dropped or wr_data_i changed before ready");

  a_rd_valid_held :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni || !rd_reset_seen)
    rd_valid_o && !rd_ready_i |=> rd_clear || (rd_valid_o && $stable(
      rd_data_o
  )))
  else $error("dnb_async_fifo: rd_valid_o dropped or rd_data_o changed before ready");

  a_no_write_when_full :
  assert property (@(posedge wr_clk_i)
    pointers_valid && wr_valid_i && wr_ready_o |-> (32'(occupancy) < DEPTH))
  else $error("dnb_async_fifo: write accepted while full");

  a_no_read_when_empty :
  assert property (@(posedge rd_clk_i) pointers_valid && rd_valid_o && rd_ready_i |-> (held != '0))
  else $error("dnb_async_fifo: read accepted while empty");

  a_occupancy_bound :
  assert property (@(posedge wr_clk_i) pointers_valid |-> (32'(occupancy) <= DEPTH))
  else $error("dnb_async_fifo: occupancy %0d above DEPTH", occupancy);

  a_stage_bound :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni || !rd_reset_seen)
    (stage_count <= 2'd1) && ((32'(stage_count) + 32'(inflight_q)) <= 2))
  else $error("dnb_async_fifo: read-ahead stage overflow");

  a_no_transfer_in_reset :
  assert property (@(posedge wr_clk_i) !wr_rst_ni |-> !wr_ready_o)
  else $error("dnb_async_fifo: wr_ready_o high in write-side reset");

  a_empty_in_reset :
  assert property (@(posedge rd_clk_i) !rd_rst_ni |-> !rd_valid_o)
  else $error("dnb_async_fifo: rd_valid_o high in read-side reset");

  // Tracked word: taken in the write domain, checked in the read domain (simulation sees
  // both); a request toggle marks a word tracked and an acknowledge toggle marks it read.
  int unsigned             wr_cnt_q;
  int unsigned             rd_cnt_q;
  int unsigned             trk_idx_q;
  logic        [WIDTH-1:0] trk_data_q;
  logic                    trk_req_q;
  logic                    trk_ack_q;
  logic                    trk_check;

  initial begin
    trk_req_q = 1'b0;
    trk_ack_q = 1'b0;
  end

  always @(posedge wr_clk_i) begin
    if (wr_clear) begin
      wr_cnt_q <= 0;
    end else if (wr_valid_i && wr_ready_o) begin
      wr_cnt_q <= wr_cnt_q + 1;
      if (trk_req_q == trk_ack_q) begin
        trk_idx_q  <= wr_cnt_q;
        trk_data_q <= wr_data_i;
        trk_req_q  <= !trk_req_q;
      end
    end
  end

  assign trk_check = pointers_valid && (trk_req_q != trk_ack_q) && rd_valid_o && rd_ready_i &&
      (rd_cnt_q == trk_idx_q);

  always @(posedge rd_clk_i) begin
    if (rd_clear || wr_clear) begin
      rd_cnt_q  <= 0;
      trk_ack_q <= trk_req_q;
    end else if (rd_valid_o && rd_ready_i) begin
      rd_cnt_q <= rd_cnt_q + 1;
      if (trk_check) begin
        trk_ack_q <= trk_req_q;
      end
    end
  end

  a_tracked_order :
  assert property (@(posedge rd_clk_i) trk_check |-> (rd_data_o == trk_data_q))
  else $error("dnb_async_fifo: tracked word %0d read out of order", trk_idx_q);

endmodule
