// dnb_prot_rx_pool: receive pool of one credit class in the protocol RX bridge (link clock).
//
// Function: CREDIT_SLOTS slots in NB one-slot-wide banks of dnb_tech_ram_2p (the register-file
//   macros in synthesis), NB the power of two at or above both FLIT_SLOTS and the slots of a
//   beat; slot number s lives in bank s mod NB at word s / NB. Up to FLIT_SLOTS received slots
//   per cycle (compacted, in order, from the unpacker's output registers) are written
//   round-robin from the write pointer, so a run of up to NB consecutive slots lands in
//   distinct banks. The header flags are kept in flops
//   beside the banks, so the head item's size is known before its read: one slot for a header,
//   BEAT_SLOTS consecutive slots (distinct banks, read in one cycle) for a beat. One item per
//   cycle is read into a two-entry fall-through output stage towards the asynchronous FIFO.
// Credits: cred_released_o (cumulative freed slots, modulo 4096) advances by the item's slots
//   in the cycle the item leaves the stage into the FIFO.
// Link loss: while link_up_i is low the pool and cred_released_o are cleared and received
//   slots are ignored, so the counts restart at zero with the partner's counters. The output
//   stage is not flushed: its items (two at most) still go to the FIFO, whose AXI side drops
//   everything while it sees the link down, so out_valid_o keeps the valid/ready rules.
// Latency: slots on rx_slot in cycle t are written at the end of t and can be read in t+1;
//   an item is on out_* 1 cycle after its read (t+2 at the earliest).
// Hazard: a read and a write of one bank word in one cycle return the old word; the occupancy
//   and header flags are updated with the write, so a slot is read only after its write.
// Handshakes: no backpressure on the slot input (credits bound it); valid/ready on out_*.
module dnb_prot_rx_pool #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned CNTW = $clog2(FSLOTS + 1)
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
    // Items towards the asynchronous FIFO
    output logic                                                              out_valid_o,
    input  logic                                                              out_ready_i,
    output logic                                                              out_hdr_o,
    output logic [         CFG.AXI_DATA_BITS-1:0]                             out_data_o,
    // Cumulative freed-slot count
    output logic [dnb_cfg_pkg::CRED_CNT_BITS-1:0]                             cred_released_o
);
  import dnb_cfg_pkg::*;

  localparam int unsigned SB = SLOT_BITS;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned BS = beat_slots(CFG);
  // Banks: enough for the slots written in one cycle and for the slots of one beat read in one.
  localparam int unsigned BankBits = $clog2((FSLOTS > BS) ? FSLOTS : BS);
  localparam int unsigned NB = 1 << BankBits;
  localparam int unsigned Slots = CFG.CREDIT_SLOTS;
  localparam int unsigned BD = Slots / NB;  // words per bank
  localparam int unsigned WordBits = $clog2(BD);
  localparam int unsigned PtrBits = BankBits + WordBits;
  localparam int unsigned OccBits = $clog2(Slots + 1);
  localparam int unsigned NeedBits = $clog2(BS + 1);
  localparam int unsigned CB = CRED_CNT_BITS;
  localparam int unsigned StageBits = 2;
  localparam int unsigned CmpBits = BankBits + 1;  // bank offsets against slot counts

  if (BD < 2) begin : g_chk_depth
    $error("dnb_prot_rx_pool: CREDIT_SLOTS must be at least twice the bank count");
  end
  if (Slots % NB != 0) begin : g_chk_banks
    $error("dnb_prot_rx_pool: CREDIT_SLOTS must be a multiple of the bank count");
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
  logic                head_hdr;

  assign wlo = wptr_q[BankBits-1:0];
  assign whi = wptr_q[PtrBits-1:BankBits];
  assign rlo = rptr_q[BankBits-1:0];
  assign rhi = rptr_q[PtrBits-1:BankBits];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      wptr_q <= '0;
      rptr_q <= '0;
      occ_q  <= '0;
    end else begin
      wptr_q <= wptr_q + PtrBits'(wr_cnt);
      if (rd_issue) begin
        rptr_q <= rptr_q + PtrBits'(need);
      end
      occ_q <= occ_q + OccBits'(wr_cnt) - (rd_issue ? OccBits'(need) : '0);
    end
  end

  // The received group padded to NB slots, for an indexed select per bank.
  logic [NB-1:0][SB-1:0] in_slot_pad;
  logic [NB-1:0]         in_hdr_pad;

  assign in_slot_pad = (NB * SB)'(rx_slot_i);
  assign in_hdr_pad  = NB'(rx_hdr_i);

  // Bank writes: bank b takes slot (b - wlo) mod NB of the received group.
  logic [NB-1:0]               bank_we;
  logic [NB-1:0][WordBits-1:0] bank_waddr;
  logic [NB-1:0][      SB-1:0] bank_wdata;
  logic [NB-1:0]               bank_whdr;
  logic [NB-1:0]               bank_re;
  logic [NB-1:0][WordBits-1:0] bank_raddr;
  logic [NB-1:0][      SB-1:0] bank_rdata;
  logic [NB-1:0][      BD-1:0] hdr_q;  // header flag per slot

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
    assign bank_whdr[b] = in_hdr_pad[woff];

    assign roff = BankBits'(b) - rlo;
    assign rsum = {1'b0, rlo} + {1'b0, roff};
    assign bank_re[b] = rd_issue && (CmpBits'(roff) < CmpBits'(need));
    assign bank_raddr[b] = rhi + WordBits'(rsum[BankBits]);

    always_ff @(posedge clk_i) begin
      if (bank_we[b]) begin
        hdr_q[b][bank_waddr[b]] <= bank_whdr[b];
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
  logic                 inflight_q;
  logic                 rd_hdr_q;
  logic [ BankBits-1:0] rd_lo_q;
  logic [StageBits-1:0] stage_count;
  logic                 stage_in_ready;
  logic [       DW-1:0] rd_item;

  assign head_hdr = hdr_q[rlo][rhi];
  assign need = head_hdr ? NeedBits'(1) : NeedBits'(BS);
  assign rd_issue = (occ_q >= OccBits'(need)) &&
                    ((StageBits + 1)'(stage_count) + (StageBits + 1)'(inflight_q) < 3'd2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= rd_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_hdr_q <= head_hdr;
      rd_lo_q  <= rlo;
    end
  end

  // Slot k of the item is in bank (rd_lo + k) mod NB.
  for (genvar k = 0; k < BS; k++) begin : g_item
    logic [BankBits-1:0] bank;
    assign bank = rd_lo_q + BankBits'(k);
    assign rd_item[SB*k+:SB] = bank_rdata[bank];
  end

  dnb_sync_fifo #(
      .WIDTH       (DW + 1),
      .DEPTH       (2),
      .FALL_THROUGH(1'b1)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (inflight_q),
      .in_ready_o (stage_in_ready),
      .in_data_i  ({rd_hdr_q, rd_item}),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o ({out_hdr_o, out_data_o}),
      .count_o    (stage_count)
  );

  // Freed-slot count ---------------------------------------------------------------------------
  logic [CB-1:0] released_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      released_q <= '0;
    end else if (out_valid_o && out_ready_i) begin
      released_q <= released_q + (out_hdr_o ? CB'(1) : CB'(BS));
    end
  end

  assign cred_released_o = released_q;

  logic unused;
  assign unused = stage_in_ready;

endmodule
