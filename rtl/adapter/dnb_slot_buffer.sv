// dnb_slot_buffer: one class's slot buffer in the flit packer, with FDI bypass.
//
// Function: a ring of DEPTH 16-byte slots with read and write pointers. The class's slot stream
//   this cycle is the buffered slots followed by the slots of the FDI item accepted in this
//   cycle (1 slot for a header item; for a beat item its item_lead_count_i lead header slots
//   and then its BEAT_SLOTS data slots); view_o shows its first VIEW_SLOTS
//   slots, so an item that meets an empty or short buffer goes straight into the flit being
//   built. take_i slots leave from the front. Every accepted item is written into the ring at
//   the write pointer; when it is taken at once the read pointer simply moves past it.
// Timing: view_o depends only on registered pointers, the ring and this cycle's item (no late
//   select); take_i, the late arbitration result, only moves the read pointer and the
//   occupancy, so no data register is enabled or shifted by it.
// Latency: combinational view; entries, pointers and occupancy update on the clock edge.
// Handshakes: ready_o (room for a whole beat, from the registered occupancy only) is the
//   caller's condition for item_valid_i; take_i never exceeds avail_o (both asserted).
// Reset: synchronous, pointers and occupancy to zero; entries are datapath and not reset.
module dnb_slot_buffer #(
    parameter  int unsigned DEPTH      = 24,
    parameter  int unsigned BEAT_SLOTS = 8,
    parameter  int unsigned VIEW_SLOTS = 15,
    localparam int unsigned SB         = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned ML         = dnb_pkg::MAX_LEAD_SLOTS,
    localparam int unsigned LW         = dnb_pkg::LEAD_COUNT_BITS,
    localparam int unsigned ITEM_SLOTS = BEAT_SLOTS + ML,
    localparam int unsigned CW         = 6
) (
    // Clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Synchronous flush (link reset)
    input  logic                          flush_i,
    // Item accepted this cycle
    input  logic                          item_valid_i,
    input  logic                          item_hdr_i,
    input  logic [BEAT_SLOTS-1:0][SB-1:0] item_data_i,
    input  logic [        LW-1:0]         item_lead_count_i,
    input  logic [        ML-1:0][SB-1:0] item_lead_i,
    // Room for the largest item
    output logic                          ready_o,
    // Slot stream view: first VIEW_SLOTS slots, header flags, and how many are valid
    output logic [VIEW_SLOTS-1:0][SB-1:0] view_o,
    output logic [VIEW_SLOTS-1:0]         view_hdr_o,
    output logic [        CW-1:0]         avail_o,
    // Slots taken into the flit this cycle
    input  logic [        CW-1:0]         take_i,
    // Registered occupancy
    output logic [        CW-1:0]         occ_o
);

  localparam int unsigned PW = $clog2(DEPTH);
  localparam int unsigned IW = $clog2(ITEM_SLOTS);

  if (DEPTH < 2 * ITEM_SLOTS) begin : g_chk_depth
    $error("dnb_slot_buffer: DEPTH must hold at least two of the largest items");
  end
  if (VIEW_SLOTS > DEPTH) begin : g_chk_view
    $error("dnb_slot_buffer: VIEW_SLOTS must not exceed DEPTH");
  end
  if (DEPTH + ITEM_SLOTS >= (1 << CW)) begin : g_chk_cw
    $error("dnb_slot_buffer: DEPTH + ITEM_SLOTS must fit the 6-bit slot counts");
  end

  localparam logic [CW-1:0] ReadyMax = CW'(DEPTH - ITEM_SLOTS);
  localparam logic [CW-1:0] ViewC = CW'(VIEW_SLOTS);
  localparam logic [PW:0] DepthC = (PW + 1)'(DEPTH);

  // Ring index arithmetic on values below 2 * DEPTH: one compare and subtract, no modulo.
  function automatic logic [PW-1:0] wrap(logic [PW:0] v);
    return (v >= DepthC) ? PW'(v - DepthC) : PW'(v);
  endfunction

  logic [DEPTH-1:0][SB-1:0] ring_q;
  logic [DEPTH-1:0]         ring_hdr_q;
  logic [   PW-1:0]         rd_q;
  logic [   PW-1:0]         wr_q;
  logic [   CW-1:0]         occ_q;
  logic [   CW-1:0]         item_slots;
  logic [   CW-1:0]         total;

  assign ready_o = (occ_q <= ReadyMax);
  assign occ_o = occ_q;
  assign item_slots = !item_valid_i ? '0 :
                      (item_hdr_i ? CW'(1) : CW'(BEAT_SLOTS) + CW'(item_lead_count_i));
  assign total = occ_q + item_slots;
  assign avail_o = (total > ViewC) ? ViewC : total;

  // ---------------------------------------------------------------------------------------
  // The item's slots in stream order: the header slot; or the lead slots, then the beat's
  // data slots (a shift by the lead count, 0 to ML: one small mux per slot).
  // ---------------------------------------------------------------------------------------
  logic [ITEM_SLOTS-1:0][SB-1:0] item_vec;
  logic [ITEM_SLOTS-1:0]         item_vec_hdr;

  for (genvar j = 0; j < ITEM_SLOTS; j++) begin : g_item
    // Lead slot index for j below ML (used only there; clamped so every index is in range).
    localparam int unsigned JL = (j < ML) ? j : ML - 1;

    logic [SB-1:0] v;
    logic          vh;

    always_comb begin
      v  = '0;
      vh = 1'b0;
      if (item_hdr_i) begin
        if (j == 0) begin
          v  = item_data_i[0];
          vh = 1'b1;
        end
      end else begin
        for (int unsigned l = 0; l <= ML; l++) begin
          if (LW'(l) == item_lead_count_i) begin
            if (j < l) begin
              v  = item_lead_i[JL];
              vh = 1'b1;
            end else if (j - l < BEAT_SLOTS) begin
              v = item_data_i[j-l];
            end
          end
        end
      end
    end

    assign item_vec[j]     = v;
    assign item_vec_hdr[j] = vh;
  end

  // ---------------------------------------------------------------------------------------
  // View: buffered slots from the read pointer, then the item's slots (bypass)
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < VIEW_SLOTS; k++) begin : g_view
    logic [PW-1:0] ring_idx;
    logic [CW-1:0] item_ofs;
    logic [SB-1:0] item_slot;
    logic          item_hdr;

    assign ring_idx = wrap((PW + 1)'(rd_q) + (PW + 1)'(k));
    assign item_ofs = CW'(k) - occ_q;

    always_comb begin
      item_slot = '0;
      item_hdr  = 1'b0;
      if (item_ofs < CW'(ITEM_SLOTS)) begin
        item_slot = item_vec[IW'(item_ofs)];
        item_hdr  = item_vec_hdr[IW'(item_ofs)];
      end
    end

    assign view_o[k]     = (CW'(k) < occ_q) ? ring_q[ring_idx] : item_slot;
    assign view_hdr_o[k] = (CW'(k) < occ_q) ? ring_hdr_q[ring_idx] : item_hdr;
  end

  // ---------------------------------------------------------------------------------------
  // Ring writes: the item's slots at the write pointer
  // ---------------------------------------------------------------------------------------
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic [PW-1:0] ofs;
    logic          wr_en;

    // Offset of this entry from the write pointer, modulo DEPTH.
    assign ofs   = wrap((PW + 1)'(e) + DepthC - (PW + 1)'(wr_q));
    assign wr_en = item_valid_i && (CW'(ofs) < item_slots);

    always_ff @(posedge clk_i) begin
      if (wr_en) begin
        ring_q[e]     <= item_vec[IW'(ofs)];
        ring_hdr_q[e] <= item_vec_hdr[IW'(ofs)];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------------------
  // take_i arrives late in the cycle (after the arbitration): the next read pointer and
  // occupancy are computed for every possible take in advance and take_i only selects one.
  localparam int unsigned TW = $clog2(VIEW_SLOTS + 1);  // take_i never exceeds VIEW_SLOTS

  // Bits of take_i above TW are zero (take_i never exceeds VIEW_SLOTS) and are not read
  // (lint waiver).
  logic [VIEW_SLOTS:0][PW-1:0] rd_next;
  logic [VIEW_SLOTS:0][CW-1:0] occ_next;

  for (genvar t = 0; t <= VIEW_SLOTS; t++) begin : g_next
    assign rd_next[t]  = wrap((PW + 1)'(rd_q) + (PW + 1)'(t));
    assign occ_next[t] = total - CW'(t);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      rd_q  <= '0;
      wr_q  <= '0;
      occ_q <= '0;
    end else begin
      rd_q  <= rd_next[take_i[TW-1:0]];
      wr_q  <= wrap((PW + 1)'(wr_q) + (PW + 1)'(item_slots));
      occ_q <= occ_next[take_i[TW-1:0]];
    end
  end

endmodule
