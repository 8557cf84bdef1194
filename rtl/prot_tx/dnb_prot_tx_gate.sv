// dnb_prot_tx_gate: link clock side of the protocol TX bridge: per class an asynchronous FIFO
// from the AXI clock, a credit counter and a credit gate in front of the FDI transmit port.
//
// Function: for each class (REQ, RSP, STREAM) a dnb_async_fifo of 16 items crosses from aclk,
//   each item with its lead header slots (REQ its AW and WS slots, RSP and STREAM one). The
//   head item moves into the class's output register only when the class's credit counter
//   holds its slots (1 for a header item, BEAT_SLOTS + lead count for a beat item); they are
//   taken in that cycle, so every item on fdi.tx_* has been paid for. Partner counts
//   (fdi.cred_partner, cumulative modulo 4096) are registered and returned as
//   (new - last) mod 4096. A partner pool (partner_pool_i) below the local CREDIT_SLOTS is held
//   back (an item passes only while the counter holds its slots plus that deficit); a larger
//   one is used up to CREDIT_SLOTS. The thresholds per class and item size are registers, so
//   the gate compares the count with a selected constant.
// Link loss: while fdi.link_up is low the head items are discarded, the output registers
//   emptied, the counters held at CREDIT_SLOTS and the last partner counts zero (the partner's
//   freed-slot counts restart at zero with its emptied pools).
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

  assign link_up = fdi.link_up;

  for (genvar c = 0; c < NCL; c++) begin : g_class
    // Lead slots this class's items carry: the FIFO stores only those. A request beat carries
    // its AW and its WS slots at most (the request class checker bounds the lead count).
    localparam int unsigned ClassLS = class_lead_slots(c);
    localparam int unsigned ReqLS = strb_slots(CFG) + 1;
    localparam int unsigned LS = ((c == int'(CL_REQ)) && (ReqLS < ClassLS)) ? ReqLS : ClassLS;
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
    assign load[c] = link_up && fifo_valid[c] && (need_sel[c] <= avail[c]) &&
                     (!out_valid_q[c] || fdi.tx_ready[c]);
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
        end else if (load[c]) begin
          out_valid_q[c] <= 1'b1;
        end else if (fdi.tx_ready[c]) begin
          out_valid_q[c] <= 1'b0;
        end
      end
    end

    // Output register: datapath, loaded with the head item (out_valid_q qualifies it).
    dnb_tech_reg_en #(
        .WIDTH(ItemBits)
    ) u_out (
        .clk_i(clk_l_i),
        .en_i (load[c]),
        .d_i  ({fifo_hdr[c], fifo_lead_count[c], rd_lead, fifo_data[c]}),
        .q_o  (out_item_q)
    );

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
