// dnb_prot_tx_gate: link clock side of the protocol TX bridge: per class an asynchronous FIFO
// from the AXI clock, a credit counter and a credit gate in front of the FDI transmit port.
//
// Function: per class (REQ, RSP, STREAM) a dnb_async_fifo of 16 items with their lead header
//   slots. The head item moves into the class's output register only when the credit counter
//   holds its slots (1 for a header item, BEAT_SLOTS + lead count for a beat item), taken in
//   that cycle. Partner counts (fdi.cred_partner, modulo 4096) are registered and returned as
//   (new - last) mod 4096. A partner pool (partner_pool_i) below CREDIT_SLOTS is held back (an
//   item passes only while the counter holds its slots plus that deficit); a larger one is used
//   up to CREDIT_SLOTS. The thresholds per class and item size are registers.
// B items (tag and BRESP) have a dnb_async_fifo of their own and cost no credit (the partner
//   holds B headers outside its pool); one enters the RSP output register whenever the RSP
//   head cannot (none, or too few credits), in turn with R items when both can.
// Link loss: while fdi.link_up is low the head items (B too) are discarded, the output
//   registers emptied, the counters held at CREDIT_SLOTS and the last partner counts zero
//   (the partner's freed-slot counts restart at zero with its emptied pools).
// Latency: an item is on fdi.tx_* 1 cycle after it reaches the FIFO head with credits;
//   a partner count reaches the counter 2 cycles after it changes.
// Handshakes: fdi.tx_valid holds with stable payload until fdi.tx_ready (or link loss).
module dnb_prot_tx_gate #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // AXI clock side: the write sides of the FIFOs
    input logic clk_a_i,
    input logic rst_a_ni,
    input logic [dnb_pkg::NUM_CLASSES-1:0] item_valid_i,
    output logic [dnb_pkg::NUM_CLASSES-1:0] item_ready_o,
    input logic [dnb_pkg::NUM_CLASSES-1:0] item_hdr_i,
    input logic [dnb_pkg::NUM_CLASSES-1:0][CFG.AXI_DATA_BITS-1:0] item_data_i,
    input logic [dnb_pkg::NUM_CLASSES-1:0][dnb_pkg::LEAD_COUNT_BITS-1:0] item_lead_count_i,
    input logic [dnb_pkg::NUM_CLASSES-1:0][dnb_pkg::MAX_LEAD_SLOTS-1:0][dnb_cfg_pkg::SLOT_BITS-1:0]
        item_lead_i,
    // AXI clock side: B items of the RSP class (tag and BRESP)
    input logic b_valid_i,
    output logic b_ready_o,
    input logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] b_tag_i,
    input logic [1:0] b_resp_i,
    // Link clock side
    input logic clk_l_i,
    input logic rst_l_ni,
    // The partner's receive pool per class (slots), constant while fdi.link_up is high
    input logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] partner_pool_i,
    // FDI transmit, credits and link state
    dnb_fdi_if.tx_bridge fdi
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned NCL = NUM_CLASSES;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned SB = SLOT_BITS;
  localparam int unsigned ML = MAX_LEAD_SLOTS;
  localparam int unsigned LW = LEAD_COUNT_BITS;
  localparam int unsigned BS = beat_slots(CFG);
  localparam int unsigned Pool = CFG.CREDIT_SLOTS;
  localparam int unsigned CountBits = $clog2(Pool + 1);
  localparam int unsigned TakeBits = $clog2(BS + ML + 1);
  localparam int unsigned CB = CRED_CNT_BITS;
  localparam int unsigned FifoDepth = 16;  // covers the two-way synchronizer delay at 1/cycle
  localparam int unsigned SyncStages = 2;
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned BItemBits = TW + 2;

  if (Pool >= (1 << (CB - 1))) begin : g_chk_pool
    $error("dnb_prot_tx_gate: CREDIT_SLOTS must be below half the count modulus");
  end
  if (ML >= (1 << LW)) begin : g_chk_lead
    $error("dnb_prot_tx_gate: LEAD_COUNT_BITS too narrow for MAX_LEAD_SLOTS");
  end

  // Per-class signals, visible to the checker.
  logic [NCL-1:0] fifo_valid;
  logic [NCL-1:0] fifo_pop;
  logic [NCL-1:0] fifo_hdr;
  logic [NCL-1:0][DW-1:0] fifo_data;
  logic [NCL-1:0][LW-1:0] fifo_lead_count;
  logic [NCL-1:0] load;  // head item moves into the output register
  logic [NCL-1:0][TakeBits-1:0] need;
  logic [NCL-1:0][TakeBits-1:0] take;
  logic [NCL-1:0][CountBits-1:0] avail;
  logic [NCL-1:0] full;
  logic [NCL-1:0][CB-1:0] cp_q;  // registered partner count
  logic [NCL-1:0][CB-1:0] last_q;  // partner count already returned
  logic [NCL-1:0][CB-1:0] give_q;
  logic [NCL-1:0] out_valid_q;
  logic [NCL-1:0] out_hdr_q;
  logic [NCL-1:0][DW-1:0] out_data_q;
  logic [NCL-1:0][LW-1:0] out_lead_count_q;
  logic link_up;
  logic [NCL-1:0][CountBits-1:0] deficit;  // local pool minus the partner's, if positive
  logic [NCL-1:0][CountBits-1:0] need_hdr_q;  // credits to hold for a header item
  logic [NCL-1:0][ML:0][CountBits-1:0] need_beat_q;  // for a beat item, by lead count
  logic [NCL-1:0][CountBits-1:0] need_sel;
  logic [NCL-1:0] load_b;  // a B item moves into the output register (RSP only)
  logic [NCL-1:0] r_ok;  // the head item may move: link up, credits held
  logic [NCL-1:0] out_free;  // the output register is empty or leaves this cycle

  // B items (RSP class) --------------------------------------------------------------------------
  logic b_valid;
  logic b_pop;
  logic [BItemBits-1:0] b_item;
  logic prefer_b_q;  // both can go: the B, since an R item went last
  logic [SB-1:0] b_slot;

  dnb_async_fifo #(
      .WIDTH      (BItemBits),
      .DEPTH      (FifoDepth),
      .SYNC_STAGES(SyncStages)
  ) u_b_fifo (
      .wr_clk_i  (clk_a_i),
      .wr_rst_ni (rst_a_ni),
      .wr_valid_i(b_valid_i),
      .wr_ready_o(b_ready_o),
      .wr_data_i ({b_tag_i, b_resp_i}),
      .rd_clk_i  (clk_l_i),
      .rd_rst_ni (rst_l_ni),
      .rd_valid_o(b_valid),
      .rd_ready_i(b_pop),
      .rd_data_o (b_item)
  );

  always_comb begin
    slot_b_t sl;
    sl      = '0;
    sl.msg  = MSG_B;
    sl.tag  = 8'(b_item[BItemBits-1:2]);
    sl.resp = b_item[1:0];
    b_slot  = sl;
  end

  assign b_pop = load_b[CL_RSP] || (!link_up && b_valid);

  always_ff @(posedge clk_l_i) begin
    if (!rst_l_ni) begin
      prefer_b_q <= 1'b0;
    end else if (load_b[CL_RSP]) begin
      prefer_b_q <= 1'b0;
    end else if (load[CL_RSP]) begin
      prefer_b_q <= 1'b1;
    end
  end

  assign link_up = fdi.link_up;

  for (genvar c = 0; c < NCL; c++) begin : g_class
    // Lead slots this class's items carry: the FIFO stores only those. A request beat carries
    // its AW and its WS slots at most (the request class checker bounds the lead count).
    localparam int unsigned LS = class_lead_slots_cfg(CFG, c);
    localparam int unsigned ItemBits = 1 + LW + LS * SB + DW;

    logic [LS-1:0][SB-1:0] wr_lead;
    logic [LS-1:0][SB-1:0] rd_lead;
    logic [LS-1:0][SB-1:0] out_lead_q;
    logic [ItemBits-1:0] out_item_q;

    assign wr_lead = item_lead_i[c][LS-1:0];

    dnb_async_fifo #(
        .WIDTH      (ItemBits),
        .DEPTH      (FifoDepth),
        .SYNC_STAGES(SyncStages)
    ) u_fifo (
        .wr_clk_i  (clk_a_i),
        .wr_rst_ni (rst_a_ni),
        .wr_valid_i(item_valid_i[c]),
        .wr_ready_o(item_ready_o[c]),
        .wr_data_i ({item_hdr_i[c], item_lead_count_i[c], wr_lead, item_data_i[c]}),
        .rd_clk_i  (clk_l_i),
        .rd_rst_ni (rst_l_ni),
        .rd_valid_o(fifo_valid[c]),
        .rd_ready_i(fifo_pop[c]),
        .rd_data_o ({fifo_hdr[c], fifo_lead_count[c], rd_lead, fifo_data[c]})
    );

    if (LS < ML) begin : g_unused_lead
      // Lead slots above the class's maximum are never used (asserted in the checker).
      logic unused_lead;
      assign unused_lead = ^item_lead_i[c][ML-1:LS];
    end

    assign need[c] = fifo_hdr[c] ? TakeBits'(1) : TakeBits'(BS) + TakeBits'(fifo_lead_count[c]);
    // A partner pool smaller than the local one leaves a deficit that the count must keep in
    // reserve. The pool is constant while the link is up, so the thresholds are registers.
    assign deficit[c] = (CB'(Pool) > partner_pool_i[c]) ?
        CountBits'(CB'(Pool) - partner_pool_i[c]) : '0;

    always_ff @(posedge clk_l_i) begin
      if (!rst_l_ni) begin
        need_hdr_q[c] <= CountBits'(1);
        for (int unsigned k = 0; k <= ML; k++) begin
          need_beat_q[c][k] <= CountBits'(BS + k);
        end
      end else begin
        need_hdr_q[c] <= CountBits'(1) + deficit[c];
        for (int unsigned k = 0; k <= ML; k++) begin
          need_beat_q[c][k] <= CountBits'(BS + k) + deficit[c];
        end
      end
    end

    assign need_sel[c] = fifo_hdr[c] ? need_hdr_q[c] : need_beat_q[c][fifo_lead_count[c]];

    // Credits are compared with the registered count only; the output register frees in the
    // cycle it is accepted, so one item per cycle passes while credits last.
    assign r_ok[c] = link_up && fifo_valid[c] && (need_sel[c] <= avail[c]);
    assign out_free[c] = !out_valid_q[c] || fdi.tx_ready[c];
    if (c == int'(CL_RSP)) begin : g_b_load
      assign load_b[c] = link_up && b_valid && out_free[c] && (!r_ok[c] || prefer_b_q);
    end else begin : g_no_b
      assign load_b[c] = 1'b0;
    end
    assign load[c] = r_ok[c] && out_free[c] && !load_b[c];
    assign fifo_pop[c] = load[c] || (!link_up && fifo_valid[c]);
    assign take[c] = load[c] ? need[c] : '0;

    dnb_credit_counter #(
        .POOL       (Pool),
        .COUNT_BITS (CountBits),
        .TAKE_BITS  (TakeBits),
        .RETURN_BITS(CB)
    ) u_credit (
        .clk_i  (clk_l_i),
        .rst_ni (rst_l_ni),
        .clear_i(!link_up),
        .take_i (take[c]),
        .give_i (give_q[c]),
        .avail_o(avail[c]),
        .full_o (full[c])
    );

    always_ff @(posedge clk_l_i) begin
      if (!rst_l_ni) begin
        cp_q[c]        <= '0;
        last_q[c]      <= '0;
        give_q[c]      <= '0;
        out_valid_q[c] <= 1'b0;
      end else begin
        cp_q[c] <= fdi.cred_partner[c];
        if (link_up) begin
          last_q[c] <= cp_q[c];
          give_q[c] <= cp_q[c] - last_q[c];  // modulo 4096
        end else begin
          last_q[c] <= '0;
          give_q[c] <= '0;
        end
        if (!link_up) begin
          out_valid_q[c] <= 1'b0;
        end else if (load[c] || load_b[c]) begin
          out_valid_q[c] <= 1'b1;
        end else if (fdi.tx_ready[c]) begin
          out_valid_q[c] <= 1'b0;
        end
      end
    end

    // Output register: datapath, loaded with the head item (out_valid_q qualifies it). A B
    // item is a header item: its slot goes to the low data slot, and the rest of the register
    // (the lead slots and the data above the slot, unused by a header item) keeps its value,
    // so the B/R select drives only the header flag, the lead count and one slot.
    localparam int unsigned LowBits = 1 + LW + SB;
    localparam int unsigned HighBits = LS * SB + DW - SB;

    logic [ LowBits-1:0] low_d;
    logic [ LowBits-1:0] low_q;
    logic [HighBits-1:0] high_q;

    assign low_d = load_b[c] ? {1'b1, LW'(0), b_slot} :
                               {fifo_hdr[c], fifo_lead_count[c], fifo_data[c][SB-1:0]};

    dnb_tech_reg_en #(
        .WIDTH(LowBits)
    ) u_out_low (
        .clk_i(clk_l_i),
        .en_i (load[c] || load_b[c]),
        .d_i  (low_d),
        .q_o  (low_q)
    );

    dnb_tech_reg_en #(
        .WIDTH(HighBits)
    ) u_out_high (
        .clk_i(clk_l_i),
        .en_i (load[c]),
        .d_i  ({rd_lead, fifo_data[c][DW-1:SB]}),
        .q_o  (high_q)
    );

    assign out_item_q = {
      low_q[LowBits-1-:1+LW], high_q[HighBits-1-:LS*SB], high_q[DW-SB-1:0], low_q[SB-1:0]
    };

    assign {out_hdr_q[c], out_lead_count_q[c], out_lead_q, out_data_q[c]} = out_item_q;

    assign fdi.tx_valid[c] = out_valid_q[c] && link_up;
    assign fdi.tx_hdr[c] = out_hdr_q[c];
    assign fdi.tx_data[c] = out_data_q[c];
    assign fdi.tx_lead_count[c] = out_lead_count_q[c];
    // Slots above the class's maximum are zero (lead slots ride in tx_lead[0] up).
    assign fdi.tx_lead[c] = (ML * SB)'(out_lead_q);
  end

  logic unused;
  assign unused = ^full;

endmodule
