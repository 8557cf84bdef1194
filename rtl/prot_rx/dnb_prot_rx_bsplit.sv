// dnb_prot_rx_bsplit: B header slots out of the response class's received slots, in front of
// its receive pool (protocol RX bridge, link clock).
//
// Function: of the up to FLIT_SLOTS slots received per cycle, the B header slots go to a B queue
//   of OUTSTANDING entries (tag and BRESP) and the others to the pool, each in received order.
//   A register stage places each slot by its rank among its kind (a prefix count over the
//   received slots, then one select per output slot); in the next cycle the other slots leave
//   on out_* as the pool's received slots, and the B slots are written into the queue (flops,
//   up to FLIT_SLOTS at its write pointer). The queue gives one B per cycle on b_*. It never
//   fills: each of this die's writes gets one B, and the tracker bounds them to OUTSTANDING,
//   retiring a write only once its B has left the queue (asserted in the checker).
// Link loss: while link_up_i is low the stage and the queue are cleared and slots ignored; a B
//   offered on b_* and not yet taken stays until taken (the AXI side drops it while it sees
//   the link down), so the offer is never withdrawn.
// Latency: rx_slot to out_* 1 cycle; a B slot to b_valid_o 2 cycles.
// Handshakes: no backpressure on the slot input (credits bound the pool, the tracker the B
//   queue); out_* carry no handshake; b_* valid/ready, b_tag_o and b_resp_o hold until ready.
module dnb_prot_rx_bsplit #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned CNTW = $clog2(FSLOTS + 1)
) (
    // Clock and reset (link clock domain)
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    // Link state
    input  logic                                                              link_up_i,
    // Received slots of the response class
    input  logic [                      CNTW-1:0]                             rx_count_i,
    input  logic [                    FSLOTS-1:0]                             rx_hdr_i,
    input  logic [                    FSLOTS-1:0][dnb_cfg_pkg::SLOT_BITS-1:0] rx_slot_i,
    // The other slots, compacted, towards the receive pool
    output logic [                      CNTW-1:0]                             out_count_o,
    output logic [                    FSLOTS-1:0]                             out_hdr_o,
    output logic [                    FSLOTS-1:0][dnb_cfg_pkg::SLOT_BITS-1:0] out_slot_o,
    // B responses, one at a time, towards the crossing to aclk
    output logic                                                              b_valid_o,
    input  logic                                                              b_ready_i,
    output logic [dnb_cfg_pkg::tag_bits(CFG)-1:0]                             b_tag_o,
    output logic [                           1:0]                             b_resp_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned SB = SLOT_BITS;
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned BW = TW + 2;  // one B: tag and BRESP
  localparam int unsigned N = CFG.OUTSTANDING;
  localparam int unsigned QPtrBits = $clog2(N);
  localparam int unsigned QCntBits = $clog2(N + 1);
  localparam int unsigned MsgBits = $bits(msg_e);
  // B slots written per cycle at most: no more than the queue holds.
  localparam int unsigned BSlots = (FSLOTS < N) ? FSLOTS : N;
  // The staged B's padded to a power of two (at most N), so a queue entry selects one by the
  // low bits of its distance from the write pointer.
  localparam int unsigned BIdxBits = (BSlots > 1) ? $clog2(BSlots) : 1;
  localparam int unsigned BPad = 1 << BIdxBits;

  if (!is_pow2(N)) begin : g_chk_depth
    $error("dnb_prot_rx_bsplit: OUTSTANDING must be a power of two (queue pointers wrap)");
  end
  if (BPad > N) begin : g_chk_slots
    $error("dnb_prot_rx_bsplit: B slots per cycle padded beyond OUTSTANDING");
  end

  // Slot kinds ---------------------------------------------------------------------------------
  logic [FSLOTS-1:0] present;
  logic [FSLOTS-1:0] is_b;
  logic [FSLOTS-1:0] keep;  // present and not a B header

  for (genvar j = 0; j < FSLOTS; j++) begin : g_kind
    assign present[j] = rst_ni && link_up_i && (CNTW'(j) < rx_count_i);
    assign is_b[j] = present[j] && rx_hdr_i[j] && (rx_slot_i[j][MsgBits-1:0] == MsgBits'(MSG_B));
    assign keep[j] = present[j] && !is_b[j];
  end

  // Ranks: the slots of the same kind before slot j, from a prefix count of log2(FLIT_SLOTS)
  // levels of small adds (each level adds the count 2^s slots back), not a chain of adds.
  function automatic logic [FSLOTS-1:0][CNTW-1:0] prefix_count(logic [FSLOTS-1:0] v);
    logic [FSLOTS-1:0][CNTW-1:0] p;
    for (int unsigned i = 0; i < FSLOTS; i++) begin
      p[i] = CNTW'(v[i]);
    end
    // Descending, so that p[i - s] is still the previous level's when p[i] takes it.
    for (int unsigned s = 1; s < FSLOTS; s = s * 2) begin
      for (int unsigned i = FSLOTS - 1; i >= s; i--) begin
        p[i] = p[i] + p[i-s];
      end
    end
    return p;
  endfunction

  logic [FSLOTS-1:0][CNTW-1:0] keep_incl;  // slots of the kind up to and including j
  logic [FSLOTS-1:0][CNTW-1:0] b_incl;
  logic [FSLOTS-1:0][CNTW-1:0] keep_rank;
  logic [FSLOTS-1:0][CNTW-1:0] b_rank;
  logic [  CNTW-1:0]           keep_count;
  logic [  CNTW-1:0]           b_count;

  assign keep_incl = prefix_count(keep);
  assign b_incl    = prefix_count(is_b);

  for (genvar j = 0; j < FSLOTS; j++) begin : g_rank
    if (j == 0) begin : g_first
      assign keep_rank[j] = '0;
      assign b_rank[j]    = '0;
    end else begin : g_later
      assign keep_rank[j] = keep_incl[j-1];
      assign b_rank[j]    = b_incl[j-1];
    end
  end

  assign keep_count = keep_incl[FSLOTS-1];
  assign b_count    = b_incl[FSLOTS-1];

  // Placement: output slot k takes the slot of rank k (only a slot at or after k can have it).
  logic [FSLOTS-1:0][SB-1:0] place_slot;
  logic [FSLOTS-1:0]         place_hdr;
  logic [BSlots-1:0][BW-1:0] place_b;

  always_comb begin
    place_slot = '0;
    place_hdr  = '0;
    for (int unsigned k = 0; k < FSLOTS; k++) begin
      for (int unsigned j = k; j < FSLOTS; j++) begin
        if (keep[j] && (keep_rank[j] == CNTW'(k))) begin
          place_slot[k] = place_slot[k] | rx_slot_i[j];
          place_hdr[k]  = place_hdr[k] | rx_hdr_i[j];
        end
      end
    end
  end

  // The fields a B slot carries (the tag's bits above TW are zero from a well-formed sender).
  logic [FSLOTS-1:0][BW-1:0] b_field;
  logic [FSLOTS-1:0]         b_field_unused;

  for (genvar j = 0; j < FSLOTS; j++) begin : g_b_field
    slot_b_t b_slot;
    assign b_slot            = slot_b_t'(rx_slot_i[j]);
    assign b_field[j]        = {TW'(b_slot.tag), b_slot.resp};
    assign b_field_unused[j] = ^{b_slot.rsvd, b_slot.tag, b_slot.msg};
  end

  always_comb begin
    place_b = '0;
    for (int unsigned k = 0; k < BSlots; k++) begin
      for (int unsigned j = k; j < FSLOTS; j++) begin
        if (is_b[j] && (b_rank[j] == CNTW'(k))) begin
          place_b[k] = place_b[k] | b_field[j];
        end
      end
    end
  end

  // Stage registers: counts are control (reset, cleared with the link), slots datapath.
  logic [  CNTW-1:0]         out_count_q;
  logic [  CNTW-1:0]         b_count_q;
  logic [FSLOTS-1:0]         out_hdr_q;
  logic [FSLOTS-1:0][SB-1:0] out_slot_q;
  logic [  BPad-1:0][BW-1:0] b_stage_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      out_count_q <= '0;
      b_count_q   <= '0;
    end else begin
      out_count_q <= keep_count;
      b_count_q   <= b_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_count != '0) begin
      out_hdr_q  <= place_hdr;
      out_slot_q <= place_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_count != '0) begin
      b_stage_q <= (BPad * BW)'(place_b);
    end
  end

  assign out_count_o = out_count_q;
  assign out_hdr_o   = out_hdr_q;
  assign out_slot_o  = out_slot_q;

  // B queue ------------------------------------------------------------------------------------
  // Entry e takes staged B number (e - wptr) mod N when that is below the staged count.
  logic [       N-1:0][BW-1:0] q_mem_q;
  logic [QPtrBits-1:0]         q_wptr_q;
  logic [QPtrBits-1:0]         q_rptr_q;
  logic [QCntBits-1:0]         q_count_q;
  logic                        q_pop;
  logic                        q_held;  // offered and not taken: kept through a link loss

  for (genvar e = 0; e < N; e++) begin : g_entry
    logic [QPtrBits-1:0] idx;
    logic                we;

    assign idx = QPtrBits'(e) - q_wptr_q;
    assign we  = (CNTW + QPtrBits)'(idx) < (CNTW + QPtrBits)'(b_count_q);

    always_ff @(posedge clk_i) begin
      if (we) begin
        q_mem_q[e] <= b_stage_q[idx[BIdxBits-1:0]];
      end
    end
  end

  logic unused;
  assign unused = ^b_field_unused;

  assign b_valid_o = (q_count_q != '0);
  assign {b_tag_o, b_resp_o} = q_mem_q[q_rptr_q];
  assign q_pop = b_valid_o && b_ready_i;
  assign q_held = b_valid_o && !b_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      q_wptr_q  <= '0;
      q_rptr_q  <= '0;
      q_count_q <= '0;
    end else if (!link_up_i) begin
      q_wptr_q  <= q_rptr_q + QPtrBits'(q_held);
      q_rptr_q  <= q_rptr_q + QPtrBits'(q_pop);
      q_count_q <= QCntBits'(q_held);
    end else begin
      q_wptr_q  <= q_wptr_q + QPtrBits'(b_count_q);
      q_rptr_q  <= q_rptr_q + QPtrBits'(q_pop);
      q_count_q <= q_count_q + QCntBits'(b_count_q) - QCntBits'(q_pop);
    end
  end

endmodule
