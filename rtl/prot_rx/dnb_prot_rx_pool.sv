// dnb_prot_rx_pool: receive pool of one credit class in the protocol RX bridge (link clock).
//
// Function: CREDIT_SLOTS slots in NB one-slot-wide banks of dnb_tech_ram_2p, NB the power of
//   two at or above FLIT_SLOTS and LEAD + BEAT_SLOTS; slot s is in bank s mod NB, word s / NB.
//   Up to FLIT_SLOTS received slots per cycle are written round-robin from the write pointer.
//   Items (protocol section, RX bridge): a beat led by the up to LEAD header slots directly
//   before it (a message header or a WS slot first, then WS slots, at most WS_SLOTS WS slots),
//   a plain beat, or a header alone when the beat its lead ends in is not in the pool yet.
//   Boundaries are decided at the write: flops beside the banks hold each slot's header flag
//   and distance to the beat its lead ends in (0: none), and a beat's arrival also updates the
//   last LEAD slots written before it. The read decision is one flop lookup at the registered
//   read pointer, a compare with the registered occupancy and out_ready_i; an item's slots are
//   in distinct banks, read in one cycle. The banks' read registers, which hold their words
//   until the next read, are the output register: out_* is the item they hold, rotated into
//   place, and the next item is read when that one leaves (or none is held).
// Credits: cred_released_o advances by the item's slots as it leaves the pool on out_*.
// Link loss: while link_up_i is low pool and count are cleared and slots ignored; an item
//   already on out_* still leaves (its AXI side drops everything while it sees the link down).
// Latency: rx_slot in cycle t to out_* in t+2 at the earliest.
// Handshakes: no backpressure on the slot input (credits bound it); valid/ready on out_*.
//   out_ready_i must come from registers (the asynchronous FIFO's registered ready): it
//   enables the bank reads.
module dnb_prot_rx_pool #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter int unsigned WS_SLOTS = 0,  // WS slots a lead may hold (request class only)
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned CNTW = $clog2(FSLOTS + 1),
    localparam int unsigned LEAD = 1 + WS_SLOTS,
    localparam int unsigned LW = $clog2(LEAD + 1)
) (
    // Clock and reset (link clock domain)
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    // Link state
    input  logic                                                              link_up_i,
    // Received slots of this class
    input  logic [                      CNTW-1:0]                             rx_count_i,
    input  logic [                    FSLOTS-1:0]                             rx_hdr_i,
    input  logic [                    FSLOTS-1:0][dnb_cfg_pkg::SLOT_BITS-1:0] rx_slot_i,
    // Items towards the asynchronous FIFO: a header alone (out_hdr_o, slot in out_data_o[127:0])
    // or a beat led by out_lead_count_o slots of out_lead_o (out_lead_o[0] first)
    output logic                                                              out_valid_o,
    input  logic                                                              out_ready_i,
    output logic                                                              out_hdr_o,
    output logic [                        LW-1:0]                             out_lead_count_o,
    output logic [                      LEAD-1:0][dnb_cfg_pkg::SLOT_BITS-1:0] out_lead_o,
    output logic [         CFG.AXI_DATA_BITS-1:0]                             out_data_o,
    // Cumulative freed-slot count
    output logic [dnb_cfg_pkg::CRED_CNT_BITS-1:0]                             cred_released_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned SB = SLOT_BITS;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned BS = beat_slots(CFG);
  localparam int unsigned MaxItem = LEAD + BS;  // slots of the largest item
  // Banks: the slots written in one cycle, and the slots of the largest item read in one.
  localparam int unsigned BankBits = $clog2((FSLOTS > MaxItem) ? FSLOTS : MaxItem);
  localparam int unsigned NB = 1 << BankBits;
  localparam int unsigned Slots = CFG.CREDIT_SLOTS;
  localparam int unsigned BD = Slots / NB;  // words per bank
  localparam int unsigned WordBits = $clog2(BD);
  localparam int unsigned PtrBits = BankBits + WordBits;
  localparam int unsigned OccBits = $clog2(Slots + 1);
  localparam int unsigned NeedBits = $clog2(MaxItem + 1);
  localparam int unsigned DistBits = $clog2(LEAD + 1);
  localparam int unsigned CB = CRED_CNT_BITS;
  localparam int unsigned CmpBits = BankBits + 1;  // bank offsets against slot counts
  // Boundary window: the last LEAD slots written, then the slots of this cycle (padded to NB).
  localparam int unsigned WinSlots = LEAD + NB;
  localparam int unsigned ItemBits = 1 + LW + LEAD * SB + DW;
  localparam int unsigned MsgBits = $bits(msg_e);  // a header slot's message code, bits [3:0]

  if (BD < 2) begin : g_chk_depth
    $error("dnb_prot_rx_pool: CREDIT_SLOTS must be at least twice the bank count");
  end
  if (Slots % NB != 0) begin : g_chk_banks
    $error("dnb_prot_rx_pool: CREDIT_SLOTS must be a multiple of the bank count");
  end
  if (LEAD > MAX_LEAD_SLOTS) begin : g_chk_lead
    $error("dnb_prot_rx_pool: a lead holds at most MAX_LEAD_SLOTS header slots");
  end

  // Slots written this cycle: none while the link is down or in reset.
  logic [CNTW-1:0] wr_cnt;

  assign wr_cnt = (rst_ni && link_up_i) ? rx_count_i : '0;

  // Pointers and occupancy -------------------------------------------------------------------
  logic [ PtrBits-1:0] wptr_q;
  logic [ PtrBits-1:0] rptr_q;
  logic [ OccBits-1:0] occ_q;
  logic [BankBits-1:0] wlo;
  logic [WordBits-1:0] whi;
  logic [BankBits-1:0] rlo;
  logic [WordBits-1:0] rhi;
  logic                rd_issue;
  logic [NeedBits-1:0] need;
  logic [NeedBits-1:0] taken;  // slots leaving the pool this cycle

  assign wlo   = wptr_q[BankBits-1:0];
  assign whi   = wptr_q[PtrBits-1:BankBits];
  assign rlo   = rptr_q[BankBits-1:0];
  assign rhi   = rptr_q[PtrBits-1:BankBits];
  assign taken = rd_issue ? need : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      wptr_q <= '0;
      rptr_q <= '0;
      occ_q  <= '0;
    end else begin
      wptr_q <= wptr_q + PtrBits'(wr_cnt);
      rptr_q <= rptr_q + PtrBits'(taken);
      occ_q  <= occ_q + OccBits'(wr_cnt) - OccBits'(taken);
    end
  end

  // Boundary window ----------------------------------------------------------------------------
  // Entry x: x < LEAD is slot wptr - LEAD + x (written earlier: its flags are in tail_*_q);
  // x >= LEAD is received slot x - LEAD. A header's distance is j when the slot j further on is
  // present and a data slot, the slots between are WS headers, and the lead keeps within
  // WS_SLOTS WS slots; a beat's first slot is the first data slot after a header.
  logic [      NB-1:0][      SB-1:0] in_slot_pad;
  logic [      NB-1:0]               in_hdr_pad;
  logic [    LEAD-1:0]               tail_hdr_q;
  logic [    LEAD-1:0]               tail_ws_q;
  logic [WinSlots-1:0]               win_hdr;
  logic [WinSlots-1:0]               win_ws;
  logic [WinSlots-1:0]               win_pres;
  logic [WinSlots-1:0][DistBits-1:0] win_dist;

  assign in_slot_pad = (NB * SB)'(rx_slot_i);
  assign in_hdr_pad  = NB'(rx_hdr_i);

  for (genvar x = 0; x < WinSlots; x++) begin : g_win
    if (x < LEAD) begin : g_old
      assign win_hdr[x]  = tail_hdr_q[x];
      assign win_ws[x]   = tail_ws_q[x];
      assign win_pres[x] = 1'b1;
    end else begin : g_new
      logic [MsgBits-1:0] msg;  // message code of a header slot
      assign msg         = in_slot_pad[x-LEAD][MsgBits-1:0];
      assign win_hdr[x]  = in_hdr_pad[x-LEAD];
      assign win_ws[x]   = (WS_SLOTS != 0) && in_hdr_pad[x-LEAD] && (msg == MSG_WS);
      assign win_pres[x] = CmpBits'(x - LEAD) < CmpBits'(wr_cnt);
    end
  end

  for (genvar x = 0; x < WinSlots; x++) begin : g_dist
    logic [LEAD:1] ok;
    for (genvar j = 1; j <= LEAD; j++) begin : g_j
      if (x + j < WinSlots) begin : g_in
        logic between;  // slots x+1 .. x+j-1 present WS headers
        always_comb begin
          between = 1'b1;
          for (int m = 1; m < j; m++) begin
            between = between && win_pres[x+m] && win_hdr[x+m] && win_ws[x+m];
          end
        end
        assign ok[j] = win_hdr[x] && between && win_pres[x+j] && !win_hdr[x+j] &&
                       ((j - 1 + int'(win_ws[x])) <= int'(WS_SLOTS));
      end else begin : g_out
        assign ok[j] = 1'b0;
      end
    end
    // At most one j holds: slot x+j is the first data slot after x.
    always_comb begin
      win_dist[x] = '0;
      for (int j = 1; j <= LEAD; j++) begin
        if (ok[j]) win_dist[x] = DistBits'(j);
      end
    end
  end

  // The last LEAD slots written, for the next cycle's window.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      tail_hdr_q <= '0;
      tail_ws_q  <= '0;
    end else if (wr_cnt != '0) begin
      for (int m = 0; m < LEAD; m++) begin
        tail_hdr_q[m] <= win_hdr[int'(wr_cnt)+m];
        tail_ws_q[m]  <= win_ws[int'(wr_cnt)+m];
      end
    end
  end

  // Banks and boundary flops -----------------------------------------------------------------
  // Bank b takes received slot (b - wlo) mod NB; the same bank may also hold one of the last
  // LEAD slots written before (one word lower), whose distance a new beat updates.
  logic [NB-1:0]                             bank_we;
  logic [NB-1:0][WordBits-1:0]               bank_waddr;
  logic [NB-1:0][      SB-1:0]               bank_wdata;
  logic [NB-1:0]                             bank_whdr;
  logic [NB-1:0][DistBits-1:0]               bank_wdist;
  logic [NB-1:0]                             old_we;
  logic [NB-1:0][WordBits-1:0]               old_waddr;
  logic [NB-1:0][DistBits-1:0]               old_wdist;
  logic [NB-1:0]                             bank_re;
  logic [NB-1:0][WordBits-1:0]               bank_raddr;
  logic [NB-1:0][      SB-1:0]               bank_rdata;
  logic [NB-1:0][      BD-1:0]               hdr_q;  // header flag per slot
  logic [NB-1:0][      BD-1:0][DistBits-1:0] dist_q;  // distance to the beat of its lead

  for (genvar b = 0; b < NB; b++) begin : g_bank
    logic [BankBits-1:0] woff;
    logic [BankBits-1:0] roff;
    logic [  BankBits:0] wsum;  // carry: bank b is past the wrap of the write group
    logic [  BankBits:0] rsum;  // carry: bank b is past the wrap of the read item

    assign woff = BankBits'(b) - wlo;
    assign wsum = {1'b0, wlo} + {1'b0, woff};
    assign bank_we[b] = CmpBits'(woff) < CmpBits'(wr_cnt);
    assign bank_waddr[b] = whi + WordBits'(wsum[BankBits]);
    assign bank_wdata[b] = in_slot_pad[woff];
    assign bank_whdr[b] = win_hdr[LEAD+int'(woff)];
    assign bank_wdist[b] = win_dist[LEAD+int'(woff)];

    // Slot wptr - NB + woff: one of the last LEAD written when woff >= NB - LEAD.
    logic [BankBits-1:0] ooff;  // window entry of that slot
    assign ooff = woff - BankBits'(NB - LEAD);
    assign old_we[b] = (wr_cnt != '0) && (CmpBits'(woff) >= CmpBits'(NB - LEAD)) &&
                       win_hdr[int'(ooff)];
    assign old_waddr[b] = whi + WordBits'(wsum[BankBits]) - WordBits'(1);
    assign old_wdist[b] = win_dist[int'(ooff)];

    assign roff = BankBits'(b) - rlo;
    assign rsum = {1'b0, rlo} + {1'b0, roff};
    assign bank_re[b] = rd_issue && (CmpBits'(roff) < CmpBits'(need));
    assign bank_raddr[b] = rhi + WordBits'(rsum[BankBits]);

    // The two writes never hit one word: they are NB slots apart.
    always_ff @(posedge clk_i) begin
      if (bank_we[b]) begin
        hdr_q[b][bank_waddr[b]]  <= bank_whdr[b];
        dist_q[b][bank_waddr[b]] <= bank_wdist[b];
      end
      if (old_we[b]) begin
        dist_q[b][old_waddr[b]] <= old_wdist[b];
      end
    end

    dnb_tech_ram_2p #(
        .WIDTH(SB),
        .DEPTH(BD)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Item read --------------------------------------------------------------------------------
  logic                head_hdr;
  logic [DistBits-1:0] head_dist;
  logic                inflight_q;  // the banks' read registers hold an item not yet taken
  logic                out_free;  // no item held, or the held one leaves this cycle
  logic                rd_alone_q;
  logic [DistBits-1:0] rd_dist_q;
  logic [BankBits-1:0] rd_lo_q;
  logic [BankBits-1:0] rd_dlo_q;  // bank of the beat's first data slot
  logic [ItemBits-1:0] rd_item;

  // The size of the item at the read pointer: a beat, a header alone, or a lead and its beat.
  function automatic logic [NeedBits-1:0] item_slots(logic hdr, logic [DistBits-1:0] lead);
    if (!hdr) return NeedBits'(BS);
    if (lead == '0) return NeedBits'(1);
    return NeedBits'(BS) + NeedBits'(lead);
  endfunction

  assign head_hdr = hdr_q[rlo][rhi];
  assign head_dist = dist_q[rlo][rhi];
  assign need = item_slots(head_hdr, head_dist);
  // A read overwrites the banks' read registers, so it waits until the held item leaves.
  // out_ready_i is the FIFO's registered ready, so this is one gate after the occupancy
  // compare, and at one item per cycle the next item is read in the cycle the held one leaves.
  assign out_free = !inflight_q || out_ready_i;
  assign rd_issue = (occ_q >= OccBits'(need)) && out_free;

  // A read issued while the link is down is not kept (its slots are being cleared); an item
  // held when the link falls still leaves.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
    end else if (rd_issue && link_up_i) begin
      inflight_q <= 1'b1;
    end else if (out_ready_i) begin
      inflight_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_alone_q <= head_hdr && (head_dist == '0);
      rd_dist_q  <= head_hdr ? head_dist : '0;
      rd_lo_q    <= rlo;
      rd_dlo_q   <= rlo + (head_hdr ? BankBits'(head_dist) : '0);
    end
  end

  // Lead slot m is in bank (rd_lo + m) mod NB, data slot k in bank (rd_dlo + k) mod NB.
  logic [LEAD-1:0][SB-1:0] rd_lead;
  logic [  BS-1:0][SB-1:0] rd_data;

  for (genvar m = 0; m < LEAD; m++) begin : g_rd_lead
    logic [BankBits-1:0] bank;
    assign bank = rd_lo_q + BankBits'(m);
    assign rd_lead[m] = bank_rdata[bank];
  end
  for (genvar k = 0; k < BS; k++) begin : g_rd_data
    logic [BankBits-1:0] bank;
    assign bank = rd_dlo_q + BankBits'(k);
    assign rd_data[k] = bank_rdata[bank];
  end

  assign rd_item = {rd_alone_q, LW'(rd_dist_q), rd_lead, rd_data};
  assign out_valid_o = inflight_q;
  assign {out_hdr_o, out_lead_count_o, out_lead_o, out_data_o} = rd_item;

  // Freed-slot count ---------------------------------------------------------------------------
  logic [CB-1:0] released_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      released_q <= '0;
    end else if (out_valid_o && out_ready_i) begin
      released_q <= released_q + (out_hdr_o ? CB'(1) : CB'(BS) + CB'(out_lead_count_o));
    end
  end

  assign cred_released_o = released_q;

endmodule
