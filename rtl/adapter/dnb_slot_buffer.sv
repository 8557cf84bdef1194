// dnb_slot_buffer: one class's slot buffer in the flit packer, with FDI bypass.
//
// Function: a ring of DEPTH 16-byte slots in ROWS rows of BANKS banks (index row * BANKS +
//   bank; BANKS: the smallest divisor of DEPTH holding the largest item and the view). The
//   slot stream is the buffered slots, then the slots of the item accepted this cycle (a
//   header slot, or item_lead_count_i lead header slots and BEAT_SLOTS data slots); view_o
//   shows its first VIEW_SLOTS slots (an item meeting a short buffer goes straight into the
//   flit). take_i slots leave from the front; every item is written at the write pointer.
// Structure: consecutive stream slots lie in distinct banks. Each bank selects its slot of the
//   item by its offset from the write bank; it offers its buffered slot or, past the
//   occupancy, the item's (bypass); a log-depth rotator by the read bank less place_i orders
//   the view and places it in the flit.
// Timing: view_o depends on registered pointers, the ring, this cycle's item and, through the
//   rotation amount only, place_i; take_i, the late arbitration result, only moves the read
//   pointer and the occupancy, so no data register is enabled or shifted by it.
// Latency: combinational view; entries, pointers and occupancy update on the clock edge.
// Handshakes: ready_o (room for a whole beat, from the registered occupancy only) is the
//   caller's condition for item_valid_i; take_i never exceeds avail_o (both asserted).
// Reset: synchronous, pointers and occupancy to zero; entries are datapath and not reset.
module dnb_slot_buffer #(
    parameter  int unsigned DEPTH      = 24,
    parameter  int unsigned BEAT_SLOTS = 8,
    parameter  int unsigned VIEW_SLOTS = 15,
    parameter  int unsigned LEAD_SLOTS = dnb_pkg::MAX_LEAD_SLOTS,
    localparam int unsigned SB         = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned ML         = LEAD_SLOTS,
    localparam int unsigned LW         = dnb_pkg::LEAD_COUNT_BITS,
    localparam int unsigned ITEM_SLOTS = BEAT_SLOTS + ML,
    localparam int unsigned CW         = dnb_pkg::SLOT_CNT_BITS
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
    // Slot stream view placed in the flit: view_o[k] is stream slot k - place_i (for k from
    // place_i on; the positions below it hold other slots, which the caller masks), header
    // flags, and how many stream slots are valid
    input  logic [        CW-1:0]         place_i,
    output logic [VIEW_SLOTS-1:0][SB-1:0] view_o,
    output logic [VIEW_SLOTS-1:0]         view_hdr_o,
    output logic [        CW-1:0]         avail_o,
    // Slots taken into the flit this cycle
    input  logic [        CW-1:0]         take_i,
    // Registered occupancy
    output logic [        CW-1:0]         occ_o
);

  // Smallest divisor of DEPTH that is at least MIN_BANKS (DEPTH itself at worst).
  function automatic int unsigned bank_count(int unsigned depth, int unsigned min_banks);
    for (int unsigned b = min_banks; b < depth; b++) begin
      if ((depth % b) == 0) begin
        return b;
      end
    end
    return depth;
  endfunction

  localparam int unsigned MinBanks = (ITEM_SLOTS > VIEW_SLOTS) ? ITEM_SLOTS : VIEW_SLOTS;
  localparam int unsigned BANKS = bank_count(DEPTH, MinBanks);
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned PW = $clog2(DEPTH);
  localparam int unsigned BW = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned RW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned STAGES = $clog2(BANKS);

  if (DEPTH < 2 * ITEM_SLOTS) begin : g_chk_depth
    $error("dnb_slot_buffer: DEPTH must hold at least two of the largest items");
  end
  if (VIEW_SLOTS > DEPTH) begin : g_chk_view
    $error("dnb_slot_buffer: VIEW_SLOTS must not exceed DEPTH");
  end
  if (LEAD_SLOTS < 1 || LEAD_SLOTS > dnb_pkg::MAX_LEAD_SLOTS) begin : g_chk_lead
    $error("dnb_slot_buffer: LEAD_SLOTS must be 1 to MAX_LEAD_SLOTS");
  end
  if (DEPTH + ITEM_SLOTS >= (1 << CW)) begin : g_chk_cw
    $error("dnb_slot_buffer: DEPTH + ITEM_SLOTS must fit the SLOT_CNT_BITS-bit slot counts");
  end

  localparam logic [CW-1:0] ReadyMax = CW'(DEPTH - ITEM_SLOTS);
  localparam logic [CW-1:0] ViewC = CW'(VIEW_SLOTS);
  localparam logic [BW:0] BanksC = (BW + 1)'(BANKS);
  localparam logic [RW-1:0] LastRow = RW'(ROWS - 1);

  // A ring position as bank and row. Advancing by n <= BANKS slots: one compare and subtract
  // on the bank, a step of the row on wrap; no modulo.
  typedef struct packed {
    logic [RW-1:0] row;
    logic [BW-1:0] bank;
  } pos_t;

  function automatic pos_t advance(pos_t p, logic [BW:0] n);
    logic [BW:0] b;
    pos_t        q;
    b = (BW + 1)'(p.bank) + n;
    q = p;
    if (b >= BanksC) begin
      q.bank = BW'(b - BanksC);
      q.row  = (p.row == LastRow) ? '0 : p.row + RW'(1);
    end else begin
      q.bank = BW'(b);
    end
    return q;
  endfunction

  // Distance from bank `from` forward to bank `to`, modulo BANKS.
  function automatic logic [BW-1:0] bank_ofs(logic [BW-1:0] to, logic [BW-1:0] from);
    return (to >= from) ? BW'(to - from) : BW'((BW + 1)'(to) + BanksC - (BW + 1)'(from));
  endfunction

  logic [ROWS-1:0][BANKS-1:0][SB-1:0] ring_q;
  logic [ROWS-1:0][BANKS-1:0]         ring_hdr_q;
  pos_t                               rd_q_pos;
  pos_t                               wr_q_pos;
  logic [  PW-1:0]                    rd_q;  // ring index of the read position
  logic [  PW-1:0]                    wr_q;  // ring index of the write position
  logic [  CW-1:0]                    occ_q;
  logic [  CW-1:0]                    item_slots;
  logic [  CW-1:0]                    total;

  assign rd_q = PW'(rd_q_pos.row) * PW'(BANKS) + PW'(rd_q_pos.bank);
  assign wr_q = PW'(wr_q_pos.row) * PW'(BANKS) + PW'(wr_q_pos.bank);

  assign ready_o = (occ_q <= ReadyMax);
  assign occ_o = occ_q;
  assign item_slots = !item_valid_i ? '0 :
                      (item_hdr_i ? CW'(1) : CW'(BEAT_SLOTS) + CW'(item_lead_count_i));
  assign total = occ_q + item_slots;
  assign avail_o = (total > ViewC) ? ViewC : total;

  // ---------------------------------------------------------------------------------------
  // The item aligned to the write bank: bank b receives item slot (b - write bank) mod BANKS
  // of the item's stream order (the header slot; or the lead slots, then the beat's data
  // slots). Each bank selects one of the item's slots by a decode of that offset and the
  // lead count: one AND-OR per bit over the item's ML + BEAT_SLOTS slots.
  // ---------------------------------------------------------------------------------------
  logic [BANKS-1:0][SB-1:0] item_bank;
  logic [BANKS-1:0]         item_bank_hdr;
  logic [BANKS-1:0][BW-1:0] wofs;  // position of each bank's slot within the item

  for (genvar b = 0; b < BANKS; b++) begin : g_item
    assign wofs[b] = bank_ofs(BW'(b), wr_q_pos.bank);

    always_comb begin
      item_bank[b]     = '0;
      item_bank_hdr[b] = 1'b0;
      if (item_hdr_i) begin
        if (wofs[b] == '0) begin
          item_bank[b]     = item_data_i[0];
          item_bank_hdr[b] = 1'b1;
        end
      end else begin
        for (int unsigned i = 0; i < ML; i++) begin
          if ((wofs[b] == BW'(i)) && (LW'(i) < item_lead_count_i)) begin
            item_bank[b]     = item_bank[b] | item_lead_i[i];
            item_bank_hdr[b] = 1'b1;
          end
        end
        for (int unsigned d = 0; d < BEAT_SLOTS; d++) begin
          if ((BW + 1)'(wofs[b]) == (BW + 1)'(item_lead_count_i) + (BW + 1)'(d)) begin
            item_bank[b] = item_bank[b] | item_data_i[d];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per bank: ring writes, and the bank's slot for the view (buffered, else the item's)
  // ---------------------------------------------------------------------------------------
  logic [BANKS-1:0][SB-1:0] bank_slot;
  logic [BANKS-1:0]         bank_hdr;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [BW-1:0] rofs;  // position of the bank's slot within the view
    logic [RW-1:0] wrow;
    logic [RW-1:0] rrow;
    logic          wr_en;

    assign rofs = bank_ofs(BW'(b), rd_q_pos.bank);
    // Banks before the write (read) bank lie in the next row. The compare is one bit wider
    // than the bank index, so that the last bank of a power-of-two count is no constant.
    assign wrow  = ((BW + 1)'(b) >= (BW + 1)'(wr_q_pos.bank)) ? wr_q_pos.row :
                   ((wr_q_pos.row == LastRow) ? '0 : wr_q_pos.row + RW'(1));
    assign rrow  = ((BW + 1)'(b) >= (BW + 1)'(rd_q_pos.bank)) ? rd_q_pos.row :
                   ((rd_q_pos.row == LastRow) ? '0 : rd_q_pos.row + RW'(1));
    assign wr_en = item_valid_i && (CW'(wofs[b]) < item_slots);

    // Ring entries are datapath registers with a load enable (a gated clock in synthesis).
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      dnb_tech_reg_en #(
          .WIDTH(SB + 1)
      ) u_entry (
          .clk_i(clk_i),
          .en_i (wr_en && (wrow == RW'(r))),
          .d_i  ({item_bank_hdr[b], item_bank[b]}),
          .q_o  ({ring_hdr_q[r][b], ring_q[r][b]})
      );
    end

    logic [SB-1:0] ring_slot;
    logic          ring_hdr;

    if (ROWS > 1) begin : g_rows
      assign ring_slot = ring_q[rrow][b];
      assign ring_hdr  = ring_hdr_q[rrow][b];
    end else begin : g_one_row
      // One row: the row pointers are constant zero and not read (lint waiver).
      logic unused_rrow;
      assign unused_rrow = ^rrow;
      assign ring_slot   = ring_q[0][b];
      assign ring_hdr    = ring_hdr_q[0][b];
    end

    assign bank_slot[b] = (CW'(rofs) < occ_q) ? ring_slot : item_bank[b];
    assign bank_hdr[b]  = (CW'(rofs) < occ_q) ? ring_hdr : item_bank_hdr[b];
  end

  // ---------------------------------------------------------------------------------------
  // View: the banks rotated to read order and placed at place_i in one rotation; view slot k
  // is bank (read bank + k - place_i) mod BANKS. The amount is computed for every place from
  // the registered read bank in advance; the late place_i (after the arbitration) only
  // selects one, so the placement needs no shifter of its own.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PLACES = VIEW_SLOTS + 1;  // place_i never exceeds VIEW_SLOTS
  localparam int unsigned PLW = $clog2(PLACES);

  logic [PLACES-1:0][BW-1:0] amt_tab;
  logic [    BW-1:0]         amt;

  assign amt_tab[0] = rd_q_pos.bank;

  for (genvar p = 1; p < PLACES; p++) begin : g_amt
    // p <= VIEW_SLOTS <= BANKS, so one conditional add of BANKS gives the residue.
    localparam logic [BW:0] PlaceC = (BW + 1)'(p % BANKS);

    if (PlaceC == '0) begin : g_amt_wrap
      // A place of BANKS slots (VIEW_SLOTS = BANKS) is a full turn.
      assign amt_tab[p] = rd_q_pos.bank;
    end else begin : g_amt_sub
      assign amt_tab[p] = ((BW + 1)'(rd_q_pos.bank) >= PlaceC) ?
          BW'((BW + 1)'(rd_q_pos.bank) - PlaceC) :
          BW'((BW + 1)'(rd_q_pos.bank) + BanksC - PlaceC);
    end
  end

  // Bits of place_i above PLW are zero (place_i never exceeds VIEW_SLOTS) and not read.
  logic unused_place;
  assign unused_place = ^place_i[CW-1:PLW];
  assign amt = amt_tab[place_i[PLW-1:0]];

  logic [STAGES:0][BANKS-1:0][SB-1:0] rrot;
  logic [STAGES:0][BANKS-1:0]         rrot_hdr;

  assign rrot[0]     = bank_slot;
  assign rrot_hdr[0] = bank_hdr;

  for (genvar s = 0; s < STAGES; s++) begin : g_rrot
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      localparam int unsigned From = (b + (1 << s)) % BANKS;

      assign rrot[s+1][b]     = amt[s] ? rrot[s][From] : rrot[s][b];
      assign rrot_hdr[s+1][b] = amt[s] ? rrot_hdr[s][From] : rrot_hdr[s][b];
    end
  end

  assign view_o     = rrot[STAGES][VIEW_SLOTS-1:0];
  assign view_hdr_o = rrot_hdr[STAGES][VIEW_SLOTS-1:0];

  // ---------------------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------------------
  // take_i arrives late in the cycle (after the arbitration): the next read pointer and
  // occupancy are computed for every possible take in advance and take_i only selects one.
  localparam int unsigned TW = $clog2(VIEW_SLOTS + 1);  // take_i never exceeds VIEW_SLOTS

  // Bits of take_i above TW are zero (take_i never exceeds VIEW_SLOTS) and are not read
  // (lint waiver).
  pos_t [VIEW_SLOTS:0]         rd_next;
  logic [VIEW_SLOTS:0][CW-1:0] occ_next;

  for (genvar t = 0; t <= VIEW_SLOTS; t++) begin : g_next
    assign rd_next[t]  = advance(rd_q_pos, (BW + 1)'(t));
    assign occ_next[t] = total - CW'(t);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      rd_q_pos <= '0;
      wr_q_pos <= '0;
      occ_q    <= '0;
    end else begin
      rd_q_pos <= rd_next[take_i[TW-1:0]];
      wr_q_pos <= advance(wr_q_pos, (BW + 1)'(item_slots));
      occ_q    <= occ_next[take_i[TW-1:0]];
    end
  end

endmodule
