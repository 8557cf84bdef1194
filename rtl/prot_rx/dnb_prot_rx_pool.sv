// dnb_prot_rx_pool: receive pool of one credit class in the protocol RX bridge (link clock).
//
// Function: CREDIT_SLOTS slots in 16 one-slot-wide banks of dnb_tech_ram_2p; slot number s
//   lives in bank s mod 16 at word s / 16. Up to FLIT_SLOTS received slots per cycle (compacted,
//   in order) are registered and then written round-robin from the write pointer, so a run of
//   up to 16 consecutive slots lands in distinct banks. The header flags are kept in flops
//   beside the banks, so the head item's size is known before its read: one slot for a header,
//   BEAT_SLOTS consecutive slots (distinct banks, read in one cycle) for a beat. One item per
//   cycle is read into a two-entry fall-through output stage towards the asynchronous FIFO.
// Credits: cred_released_o (cumulative freed slots, modulo 4096) advances by the item's slots
//   in the cycle the item leaves the stage into the FIFO.
// Link loss: while link_up_i is low the pool and cred_released_o are cleared and received
//   slots are ignored, so the counts restart at zero with the partner's counters. The output
//   stage is not flushed: its items (two at most) still go to the FIFO, whose AXI side drops
//   everything while it sees the link down, so out_valid_o keeps the valid/ready rules.
// Latency: slots on rx_slot in cycle t are written at the end of t+1 and can be read in t+2;
//   an item is on out_* 1 cycle after its read (t+3 at the earliest).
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
  localparam int unsigned NB = 16;  // banks
  localparam int unsigned BankBits = 4;
  localparam int unsigned Slots = CFG.CREDIT_SLOTS;
  localparam int unsigned BD = Slots / NB;  // words per bank
  localparam int unsigned WordBits = $clog2(BD);
  localparam int unsigned PtrBits = BankBits + WordBits;
  localparam int unsigned OccBits = $clog2(Slots + 1);
  localparam int unsigned NeedBits = $clog2(BS + 1);
  localparam int unsigned CB = CRED_CNT_BITS;
  localparam int unsigned StageBits = 2;
  localparam int unsigned CmpBits = 5;  // bank offsets (0..15) against slot counts (0..16)

  if (FSLOTS > NB) begin : g_chk_fslots
    $error("dnb_prot_rx_pool: FLIT_SLOTS above the 16 banks");
  end
  if (BD < 2) begin : g_chk_depth
    $error("dnb_prot_rx_pool: CREDIT_SLOTS must be at least 32");
  end

  // Input register --------------------------------------------------------------------------
  logic [  CNTW-1:0]         in_cnt_q;
  logic [FSLOTS-1:0]         in_hdr_q;
  logic [FSLOTS-1:0][SB-1:0] in_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      in_cnt_q <= '0;
    end else begin
      in_cnt_q <= rx_count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_count_i != '0) begin
      in_hdr_q  <= rx_hdr_i;
      in_slot_q <= rx_slot_i;
    end
  end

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
      wptr_q <= wptr_q + PtrBits'(in_cnt_q);
      if (rd_issue) begin
        rptr_q <= rptr_q + PtrBits'(need);
      end
      occ_q <= occ_q + OccBits'(in_cnt_q) - (rd_issue ? OccBits'(need) : '0);
    end
  end

  // Bank writes: bank b takes slot (b - wlo) mod 16 of the registered group.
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
    assign bank_we[b] = CmpBits'(woff) < CmpBits'(in_cnt_q);
    assign bank_waddr[b] = whi + WordBits'(wsum[BankBits]);
    always_comb begin
      bank_wdata[b] = '0;
      bank_whdr[b]  = 1'b0;
      for (int unsigned j = 0; j < FSLOTS; j++) begin
        if (woff == BankBits'(j)) begin
          bank_wdata[b] = in_slot_q[j];
          bank_whdr[b]  = in_hdr_q[j];
        end
      end
    end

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

  // Slot k of the item is in bank (rd_lo + k) mod 16.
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
