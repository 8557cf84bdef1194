// dnb_async_fifo_fv: formal harness of dnb_async_fifo (SymbiYosys multiclock, async_fifo.sby).
//
// Function: the two clocks are free inputs, so their edges interleave in every order; free
//   inputs drive both handshakes. A shadow counts writes (write domain) and reads (read
//   domain) and follows one word chosen by track_i by its write index. Proved: words held
//   (writes minus reads) never above the capacity (DEPTH plus the two-word read stage) and
//   never below zero (no overflow, no underflow or duplication); the tracked word is read
//   exactly at its index (data order); read valid and data held until ready. Assumed: both
//   resets low together from the start for SYNC_STAGES+2 edges of each clock, then high (one
//   reset at power-up; a reset under traffic is not proved). Checks are registered error
//   flags per domain, asserted in every step. The same properties are concurrent SVA in
//   dnb_async_fifo_chk.
module dnb_async_fifo_fv #(
    parameter int unsigned WIDTH       = 1,
    parameter int unsigned DEPTH       = 4,
    parameter int unsigned SYNC_STAGES = 2
) (
    // Clocks and free inputs
    input logic             wr_clk_i,
    input logic             rd_clk_i,
    input logic             wr_rst_ni,
    input logic             rd_rst_ni,
    input logic             wr_valid_i,
    input logic [WIDTH-1:0] wr_data_i,
    input logic             rd_ready_i,
    input logic             track_i
);

  localparam int unsigned Capacity = DEPTH + 2;
  localparam int unsigned CntBits = $clog2(Capacity) + 2;
  localparam int unsigned EdgeBits = 3;
  localparam int unsigned ResetEdges = SYNC_STAGES + 2;

  logic                wr_ready;
  logic                rd_valid;
  logic [   WIDTH-1:0] rd_data;
  logic                wr_fire;
  logic                rd_fire;
  // Reset at power-up, counted in edges of each clock.
  logic [EdgeBits-1:0] wr_edges_q = '0;
  logic [EdgeBits-1:0] rd_edges_q = '0;
  logic                in_reset;
  // Shadow: write and read counts, tracked word, error flags.
  logic [ CntBits-1:0] wr_cnt_q = '0;
  logic [ CntBits-1:0] rd_cnt_q = '0;
  logic [ CntBits-1:0] held;
  logic                tracking_q = 1'b0;
  logic [ CntBits-1:0] tracked_idx_q;
  logic [   WIDTH-1:0] tracked_q;
  logic                done_q = 1'b0;  // the tracked word has been read
  logic                hold_q = 1'b0;
  logic [   WIDTH-1:0] hold_data_q;
  logic                err_order_q = 1'b0;
  logic                err_hold_q = 1'b0;

  dnb_async_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_dut (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_ni),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data)
  );

  assign in_reset = (wr_edges_q < EdgeBits'(ResetEdges)) || (rd_edges_q < EdgeBits'(ResetEdges));
  assign wr_fire  = wr_valid_i && wr_ready;
  assign rd_fire  = rd_valid && rd_ready_i;
  assign held     = wr_cnt_q - rd_cnt_q;

  always_comb begin
    assume (wr_rst_ni == !in_reset);
    assume (rd_rst_ni == !in_reset);
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_edges_q < EdgeBits'(ResetEdges)) begin
      wr_edges_q <= wr_edges_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_edges_q < EdgeBits'(ResetEdges)) begin
      rd_edges_q <= rd_edges_q + 1'b1;
    end
  end

  // Write domain: count writes, capture the tracked word with its index.
  always_ff @(posedge wr_clk_i) begin
    if (in_reset) begin
      wr_cnt_q   <= '0;
      tracking_q <= 1'b0;
    end else if (wr_fire) begin
      wr_cnt_q <= wr_cnt_q + 1'b1;
      if (track_i && !tracking_q) begin
        tracking_q    <= 1'b1;
        tracked_idx_q <= wr_cnt_q;
        tracked_q     <= wr_data_i;
      end
    end
  end

  // Read domain: count reads, check the tracked word and the held output.
  always_ff @(posedge rd_clk_i) begin
    if (in_reset) begin
      rd_cnt_q    <= '0;
      done_q      <= 1'b0;
      hold_q      <= 1'b0;
      err_order_q <= 1'b0;
      err_hold_q  <= 1'b0;
    end else begin
      if (rd_fire) begin
        rd_cnt_q <= rd_cnt_q + 1'b1;
        if (tracking_q && !done_q && (rd_cnt_q == tracked_idx_q)) begin
          done_q <= 1'b1;
          if (rd_data != tracked_q) begin
            err_order_q <= 1'b1;
          end
        end
      end
      if (hold_q && !(rd_valid && (rd_data == hold_data_q))) begin
        err_hold_q <= 1'b1;
      end
      hold_q      <= rd_valid && !rd_ready_i;
      hold_data_q <= rd_data;
    end
  end

  always_comb begin
    if (!in_reset) begin
      assert (held <= CntBits'(Capacity));
      assert (!err_order_q);
      assert (!err_hold_q);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lemmas for the induction (k-induction needs them; each is proved as well), from the end
  // of the power-up reset: the resets' synchronizers only rise; gray pointers match their
  // binary ones; the shadow counts match the pointers; each synchronized pointer stage holds
  // a pointer value between the reader's and the writer's, older stages first; the write
  // ready flag implies room; the tracked word sits where its index says.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PtrBits = $clog2(DEPTH) + 1;
  typedef logic [PtrBits-1:0] ptr_t;

  function automatic ptr_t gray_to_bin(ptr_t g);
    ptr_t b;
    b[PtrBits-1] = g[PtrBits-1];
    for (int i = PtrBits - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

  function automatic ptr_t bin_to_gray(ptr_t b);
    return b ^ (b >> 1);
  endfunction

  ptr_t wr_bin;
  ptr_t rd_bin;
  ptr_t wr_seen_rd0;  // write pointer, first synchronizer stage in the read domain
  ptr_t wr_seen_rd1;  // write pointer as the read side uses it
  ptr_t rd_seen_wr0;
  ptr_t rd_seen_wr1;
  ptr_t stage_n;
  logic [CntBits-1:0] trk_ofs;

  for (genvar b = 0; b < PtrBits; b++) begin : g_sync_bits
    assign wr_seen_rd0[b] = u_dut.g_sync_wr_ptr[b].u_sync.sync_q[0];
    assign wr_seen_rd1[b] = u_dut.g_sync_wr_ptr[b].u_sync.sync_q[1];
    assign rd_seen_wr0[b] = u_dut.g_sync_rd_ptr[b].u_sync.sync_q[0];
    assign rd_seen_wr1[b] = u_dut.g_sync_rd_ptr[b].u_sync.sync_q[1];
  end

  assign wr_bin  = u_dut.wr_bin_q;
  assign rd_bin  = u_dut.rd_bin_q;
  assign stage_n = ptr_t'(u_dut.skid_valid_q) + ptr_t'(u_dut.inflight_q);
  assign trk_ofs = tracked_idx_q - rd_cnt_q;

  // Reset phase, by edges of each clock with reset low: the first registers the reset and
  // clears the reset synchronizers, the second clears pointers and flags, the third the
  // pointer synchronizers; a side stays cleared until it sees the other out of reset.
  always_comb begin
    if (in_reset && (wr_edges_q >= EdgeBits'(1))) begin
      assert (!u_dut.wr_rst_q && (u_dut.u_sync_rd_rst.sync_q == '0));
    end
    if (in_reset && (rd_edges_q >= EdgeBits'(1))) begin
      assert (!u_dut.rd_rst_q && (u_dut.u_sync_wr_rst.sync_q == '0));
    end
    if ((wr_edges_q >= EdgeBits'(2)) && u_dut.wr_clear) begin
      assert ((wr_bin == '0) && (u_dut.wr_gray_q == '0) && !u_dut.wr_ready_q);
      assert ((wr_cnt_q == '0) && !tracking_q);
    end
    if ((wr_edges_q >= EdgeBits'(3)) && u_dut.wr_clear) begin
      assert ((rd_seen_wr0 == '0) && (rd_seen_wr1 == '0));
    end
    if ((rd_edges_q >= EdgeBits'(2)) && u_dut.rd_clear) begin
      assert ((rd_bin == '0) && (u_dut.rd_gray_q == '0) && (rd_cnt_q == '0));
      assert (!u_dut.inflight_q && !u_dut.skid_valid_q && !hold_q);
      assert (!err_order_q && !err_hold_q && !done_q);
    end
    if ((rd_edges_q >= EdgeBits'(3)) && u_dut.rd_clear) begin
      assert ((wr_seen_rd0 == '0) && (wr_seen_rd1 == '0));
    end
  end

  always_comb begin
    if (!in_reset) begin
      assert (!u_dut.u_sync_rd_rst.sync_q[0] || u_dut.rd_rst_q);
      assert (!u_dut.u_sync_rd_rst.sync_q[1] || u_dut.u_sync_rd_rst.sync_q[0]);
      assert (!u_dut.u_sync_wr_rst.sync_q[0] || u_dut.wr_rst_q);
      assert (!u_dut.u_sync_wr_rst.sync_q[1] || u_dut.u_sync_wr_rst.sync_q[0]);
      assert (u_dut.wr_gray_q == bin_to_gray(wr_bin));
      assert (u_dut.rd_gray_q == bin_to_gray(rd_bin));
      assert (wr_bin == ptr_t'(wr_cnt_q));
      assert (!hold_q || (rd_valid && (rd_data == hold_data_q)));
      assert (rd_bin == ptr_t'(rd_cnt_q) + stage_n);
      assert (!(u_dut.skid_valid_q && !u_dut.inflight_q));
      assert ((wr_bin - rd_bin) <= ptr_t'(DEPTH));
      assert ((gray_to_bin(wr_seen_rd1) - rd_bin) <= (gray_to_bin(wr_seen_rd0) - rd_bin));
      assert ((gray_to_bin(wr_seen_rd0) - rd_bin) <= (wr_bin - rd_bin));
      assert ((rd_bin - gray_to_bin(rd_seen_wr0)) <= (rd_bin - gray_to_bin(rd_seen_wr1)));
      assert ((wr_bin - gray_to_bin(rd_seen_wr1)) <= ptr_t'(DEPTH));
      assert ((rd_bin - gray_to_bin(rd_seen_wr1)) <= (wr_bin - gray_to_bin(rd_seen_wr1)));
      assert (!u_dut.wr_ready_q || ((wr_bin - gray_to_bin(rd_seen_wr1)) != ptr_t'(DEPTH)));
      assert (!done_q || tracking_q);
      assert (!tracking_q || done_q || (trk_ofs < held));
      if (tracking_q && !done_q) begin
        if (CntBits'(trk_ofs) >= CntBits'(stage_n)) begin
          assert (u_dut.u_storage.g_array.mem_q[tracked_idx_q[PtrBits-2:0]] == tracked_q);
        end else if ((trk_ofs == '0) && u_dut.skid_valid_q) begin
          assert (u_dut.skid_q == tracked_q);
        end else begin
          assert (u_dut.u_storage.g_array.rdata_q == tracked_q);
        end
      end
    end
  end

endmodule
