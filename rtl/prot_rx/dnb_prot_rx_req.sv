// dnb_prot_rx_req: request class of the protocol RX bridge (AXI clock domain): the partner's
// requests replayed on the local AXI4 manager port.
//
// Function: one item per cycle from the request class FIFO, in order, taken whole: a header
//   alone (AW, AR or WS), or a W beat led by up to 1 + WS_SLOTS header slots (an AW or AR
//   first, then the beat's WS slots). An AW gives an AW (AWID = tag) and queues its burst; an
//   AR gives an AR; WS slots give the strobe parts of the next beat (those of the item itself
//   first, then those of earlier WS items); a beat gives a W beat with those strobes (without
//   WS: the strobe its burst implies, dnb_prot_strb_gen) and WLAST from the burst length. A
//   beat belongs to the oldest queued burst, or to its item's own AW when none is queued. AW
//   and AR leave through queues of OUTSTANDING entries (a subordinate may wait for W before
//   AWREADY or ARREADY), W through an output register (dnb_reg_slice). A header slot with an
//   unknown message code, or an AW or AR after a lead's first slot, is dropped and raises
//   err_proto_o.
// Link loss: while link_up_i is low the FIFO is emptied and the items dropped; every burst
//   whose AW was already taken is completed with its remaining W beats, WSTRB zero.
// Latency: item to AW/AR/W valid 1 cycle (queue or output register).
// Handshakes: valid/ready; an item waits at the head until every channel it feeds has room.
module dnb_prot_rx_req #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (AXI clock domain)
    input logic clk_i,
    input logic rst_ni,
    // Link state, synchronized to aclk
    input logic link_up_i,
    // Request class items from the link clock side
    input logic item_valid_i,
    output logic item_ready_o,
    input logic item_hdr_i,
    input logic [dnb_pkg::LEAD_COUNT_BITS-1:0] item_lead_count_i,
    input logic [dnb_cfg_pkg::strb_slots(CFG):0][dnb_cfg_pkg::SLOT_BITS-1:0] item_lead_i,
    input logic [CFG.AXI_DATA_BITS-1:0] item_data_i,
    // AXI4 manager port, requests
    dnb_axi_if.mgr_req m_axi,
    // Manager-port requests accepted (one-cycle events with the tag), for the TX bridge's
    // count of requests whose responses are still owed
    output logic mgr_aw_o,
    output logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_aw_tag_o,
    output logic mgr_ar_o,
    output logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_ar_tag_o,
    // Header with an unknown message code (one-cycle event)
    output logic err_proto_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned SW = DW / 8;
  localparam int unsigned ADW = CFG.AXI_ADDR_BITS;
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned NPARTS = strb_slots(CFG);
  localparam int unsigned WS_STRB = 120;
  localparam int unsigned AL = $clog2(SW);
  localparam int unsigned WBits = DW + SW + 1;
  localparam int unsigned BurstBits = $clog2(CFG.OUTSTANDING + 1);
  localparam int unsigned BeatBits = 9;

  // One AW or AR request for the manager port; its ID is the tag.
  typedef struct packed {
    logic [TW-1:0]  id;
    logic [ADW-1:0] addr;
    logic [7:0]     len;
    logic [2:0]     size;
    logic [1:0]     burst;
    logic           lock;
    logic [3:0]     cache;
    logic [2:0]     prot;
    logic [3:0]     qos;
    logic [3:0]     region;
  } ax_mgr_t;

  localparam int unsigned AxBits = $bits(ax_mgr_t);

  if (NPARTS > 2) begin : g_chk_parts
    $error("dnb_prot_rx_req: more than two WS parts per beat");
  end

  localparam int unsigned Lead = 1 + NPARTS;

  // Item decode: the message header (lead slot 0, or the slot of a header item) and the WS
  // slots (the rest of the lead, or lead slot 0 / the header item when it is a WS).
  logic     [SLOT_BITS-1:0]              first_slot;
  logic                                  has_beat;
  logic     [     Lead-1:0]              lead_here;  // lead slot present
  logic     [     Lead-1:0]              lead_ws;  // present and a WS slot
  logic     [     Lead-1:0]              lead_bad;  // present, and neither a WS nor a leading AW/AR
  slot_ax_t                              ax;
  logic                                  is_aw;
  logic                                  is_ar;
  logic                                  is_bad;
  logic                                  is_w;
  logic     [   NPARTS-1:0]              ws_part_here;  // strobe part p carried by this item
  logic     [   NPARTS-1:0][WS_STRB-1:0] ws_part_strb;

  assign has_beat = !item_hdr_i;
  assign first_slot = item_hdr_i ? item_data_i[SLOT_BITS-1:0] : item_lead_i[0];
  assign ax = slot_ax_t'(first_slot);

  slot_ws_t [Lead-1:0] lead_slot;  // the header slots of the item, in order

  for (genvar j = 0; j < Lead; j++) begin : g_lead
    assign lead_slot[j] = slot_ws_t'((j == 0) ? first_slot : item_lead_i[j]);
    assign lead_here[j] = (j == 0) ? (item_hdr_i || (item_lead_count_i != '0))
                                   : (has_beat && (int'(item_lead_count_i) > j));
    assign lead_ws[j] = lead_here[j] && (lead_slot[j].msg == MSG_WS);
    assign lead_bad[j] = lead_here[j] && !lead_ws[j] &&
        ((j != 0) || !((lead_slot[j].msg == MSG_AW) || (lead_slot[j].msg == MSG_AR)));
  end

  // Strobe parts: a later WS slot of one part overrides an earlier one.
  always_comb begin
    ws_part_here = '0;
    ws_part_strb = '0;
    for (int j = 0; j < Lead; j++) begin
      if (lead_ws[j]) begin
        ws_part_here[(NPARTS>1)?lead_slot[j].part[0] : 0] = 1'b1;
        ws_part_strb[(NPARTS>1)?lead_slot[j].part[0] : 0] = lead_slot[j].strb;
      end
    end
  end

  assign is_aw  = lead_here[0] && (ax.msg == MSG_AW);
  assign is_ar  = lead_here[0] && (ax.msg == MSG_AR);
  assign is_bad = |lead_bad;
  assign is_w   = has_beat;

  // Channel input sides.
  logic                 aw_in_ready;
  logic                 ar_in_ready;
  logic                 w_in_valid;
  logic                 w_in_ready;
  logic [    WBits-1:0] w_in;
  logic                 bq_in_ready;
  logic                 bq_room;
  logic                 bq_valid;
  logic [          7:0] bq_len;
  logic                 bq_pop;
  logic [BurstBits-1:0] bq_count;

  // Burst progress and the dead-burst count.
  logic [ BeatBits-1:0] beat_q;  // beats of the head burst already sent
  logic [BurstBits-1:0] dead_q;  // the oldest queued bursts, completed with zero strobes
  logic                 w_last;
  logic                 dead_mode;
  logic                 w_from_item;
  logic                 w_sent;

  assign w_last = (beat_q == BeatBits'(bq_len));
  assign dead_mode = (dead_q != '0);

  // Item acceptance --------------------------------------------------------------------------
  // An item is taken whole, once every channel it feeds has room: the AW queue and the burst
  // queue for an AW, the AR queue for an AR, the W output register and a burst
  // (queued, or the item's own AW) for a beat. Room comes from registered counts and flags,
  // and for W from the port's ready through the output register's one gate (its valid
  // is a register, so no loop forms through a subordinate whose ready follows valid). The burst
  // queue's fall-through ready depends on the W side, so using it here would close a loop.
  logic take;
  logic aw_ok;
  logic ar_ok;
  logic w_ok;
  logic bq_nonempty;
  logic take_aw;
  logic take_ar;
  logic take_w;

  assign bq_room = (bq_count != BurstBits'(CFG.OUTSTANDING));
  assign bq_nonempty = (bq_count != '0);
  assign aw_ok = !is_aw || (aw_in_ready && bq_room);
  assign ar_ok = !is_ar || ar_in_ready;
  assign w_ok = !is_w || ((bq_nonempty || is_aw) && !dead_mode && w_in_ready);
  assign take = link_up_i && item_valid_i && aw_ok && ar_ok && w_ok;
  assign take_aw = take && is_aw;
  assign take_ar = take && is_ar;
  assign take_w = take && is_w;
  assign w_from_item = take_w;
  assign item_ready_o = !link_up_i || take;
  assign err_proto_o = take && is_bad;
  assign mgr_aw_o = take_aw;
  assign mgr_aw_tag_o = TW'(ax.tag);
  assign mgr_ar_o = take_ar;
  assign mgr_ar_tag_o = TW'(ax.tag);

  // Strobes of the next beat ---------------------------------------------------------------
  logic [NPARTS-1:0][WS_STRB-1:0] strb_q;
  logic                           strb_set_q;
  logic [    SW-1:0]              beat_strb;
  logic [    AL-1:0]              bq_addr;
  logic [       2:0]              bq_size;
  logic [       1:0]              bq_burst;
  logic [    SW-1:0]              implied;  // implied strobe of the head burst's next beat

  logic [NPARTS-1:0][WS_STRB-1:0] strb_cur;  // this item's parts over the held ones

  // Strobes of WS items without a beat are held for the next beat, which clears them.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      strb_set_q <= 1'b0;
    end else if (!link_up_i || take_w) begin
      strb_set_q <= 1'b0;
    end else if (take && (ws_part_here != '0)) begin
      strb_set_q <= 1'b1;
    end
  end

  for (genvar p = 0; p < NPARTS; p++) begin : g_part
    always_ff @(posedge clk_i) begin
      if (take && ws_part_here[p]) begin
        strb_q[p] <= ws_part_strb[p];
      end
    end
    assign strb_cur[p] = ws_part_here[p] ? ws_part_strb[p] : strb_q[p];
  end

  assign beat_strb = (strb_set_q || (ws_part_here != '0)) ? SW'(strb_cur) : implied;

  // W channel: from items, or zero-strobe beats for dead bursts.
  // Offered only when the output register has room (empty, or its beat leaves this cycle), so
  // an offer is always taken and a link loss never withdraws one.
  assign w_in_valid = dead_mode ? (bq_valid && w_in_ready) : w_from_item;
  assign w_in = dead_mode ? {w_last, {SW{1'b0}}, {DW{1'b0}}} : {w_last, beat_strb, item_data_i};
  assign w_sent = w_in_valid && w_in_ready;
  assign bq_pop = w_sent && w_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q <= '0;
      dead_q <= '0;
    end else begin
      if (bq_pop) begin
        beat_q <= '0;
      end else if (w_sent) begin
        beat_q <= beat_q + BeatBits'(1);
      end
      // While the link is down every queued burst is dead (no AW is taken then).
      if (!link_up_i) begin
        dead_q <= bq_count - BurstBits'(bq_pop);
      end else if (bq_pop && dead_mode) begin
        dead_q <= dead_q - BurstBits'(1);
      end
    end
  end

  // Burst queue: length and what the implied strobes need (low address bits, size, burst).
  dnb_sync_fifo #(
      .WIDTH       (8 + AL + 3 + 2),
      .DEPTH       (CFG.OUTSTANDING),
      .FALL_THROUGH(1'b1)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take_aw),
      .in_ready_o (bq_in_ready),
      .in_data_i  ({ax.len, AL'(ax.addr), ax.size, ax.burst}),
      .out_valid_o(bq_valid),
      .out_ready_i(bq_pop),
      .out_data_o ({bq_len, bq_addr, bq_size, bq_burst}),
      .count_o    (bq_count)
  );

  // Implied strobe of the head burst's next beat, for beats that come without WS slots.
  dnb_prot_strb_gen #(
      .DATA_BITS(DW)
  ) u_strb_gen (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .addr_i (bq_addr),
      .size_i (bq_size),
      .burst_i(bq_burst),
      .len_i  (bq_len[3:0]),
      .step_i (w_sent),
      .last_i (w_last),
      .strb_o (implied)
  );

  // Output channels ----------------------------------------------------------------------------
  ax_mgr_t             ax_in;
  ax_mgr_t             aw_out;
  ax_mgr_t             ar_out;
  logic    [WBits-1:0] w_out;

  always_comb begin
    ax_in.id     = TW'(ax.tag);
    ax_in.addr   = ADW'(ax.addr);
    ax_in.len    = ax.len;
    ax_in.size   = ax.size;
    ax_in.burst  = ax.burst;
    ax_in.lock   = ax.lock;
    ax_in.cache  = ax.cache;
    ax_in.prot   = ax.prot;
    ax_in.qos    = ax.qos;
    ax_in.region = ax.region;
  end

  // AW queue of OUTSTANDING entries: a subordinate may wait for WVALID before it raises
  // AWREADY (AMBA AXI4), and the AW items of the partner's outstanding writes (at most
  // OUTSTANDING) can all precede the first W item in the class stream, so every one of them
  // must fit here for that burst's W beats to be reached.
  logic [$clog2(CFG.OUTSTANDING+1)-1:0] awq_count;

  dnb_sync_fifo #(
      .WIDTH       (AxBits),
      .DEPTH       (CFG.OUTSTANDING),
      .FALL_THROUGH(1'b0)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take_aw),
      .in_ready_o (aw_in_ready),
      .in_data_i  (ax_in),
      .out_valid_o(m_axi.aw_valid),
      .out_ready_i(m_axi.aw_ready),
      .out_data_o (aw_out),
      .count_o    (awq_count)
  );

  // AR queue of OUTSTANDING entries, for the same reason: a subordinate may hold ARREADY
  // until it has the W data of a write it already accepted, and the partner's outstanding
  // reads (at most OUTSTANDING) can all precede that write's W items in the class stream. With
  // a shorter AR output, an AR at the head would stop every W beat behind it.
  logic [$clog2(CFG.OUTSTANDING+1)-1:0] arq_count;

  dnb_sync_fifo #(
      .WIDTH       (AxBits),
      .DEPTH       (CFG.OUTSTANDING),
      .FALL_THROUGH(1'b0)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take_ar),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ax_in),
      .out_valid_o(m_axi.ar_valid),
      .out_ready_i(m_axi.ar_ready),
      .out_data_o (ar_out),
      .count_o    (arq_count)
  );

  dnb_reg_slice #(
      .WIDTH(WBits)
  ) u_w_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(m_axi.w_valid),
      .out_ready_i(m_axi.w_ready),
      .out_data_o (w_out)
  );

  // The manager port's ID is the tag (the interface has TAG_BITS of ID in dnb_d2d_top).
  assign m_axi.aw_id                                = aw_out.id;
  assign m_axi.aw_addr                              = aw_out.addr;
  assign m_axi.aw_len                               = aw_out.len;
  assign m_axi.aw_size                              = aw_out.size;
  assign m_axi.aw_burst                             = aw_out.burst;
  assign m_axi.aw_lock                              = aw_out.lock;
  assign m_axi.aw_cache                             = aw_out.cache;
  assign m_axi.aw_prot                              = aw_out.prot;
  assign m_axi.aw_qos                               = aw_out.qos;
  assign m_axi.aw_region                            = aw_out.region;
  assign m_axi.ar_id                                = ar_out.id;
  assign m_axi.ar_addr                              = ar_out.addr;
  assign m_axi.ar_len                               = ar_out.len;
  assign m_axi.ar_size                              = ar_out.size;
  assign m_axi.ar_burst                             = ar_out.burst;
  assign m_axi.ar_lock                              = ar_out.lock;
  assign m_axi.ar_cache                             = ar_out.cache;
  assign m_axi.ar_prot                              = ar_out.prot;
  assign m_axi.ar_qos                               = ar_out.qos;
  assign m_axi.ar_region                            = ar_out.region;
  assign {m_axi.w_last, m_axi.w_strb, m_axi.w_data} = w_out;

  logic unused;
  // Strobe bits above the data width exist only because a WS slot holds 120 of them.
  logic unused_slot;
  assign unused_slot = ^{ax.rsvd, ax.tag, ax.addr, item_lead_i, item_data_i[DW-1:SLOT_BITS]};
  assign unused = ^{bq_in_ready, awq_count, arq_count, unused_slot, strb_cur, lead_slot};

endmodule
