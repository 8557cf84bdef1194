// dnb_flit_unpacker: header decode, slot demux per class, credit and ack extraction.
//
// Function: stage 1 (aligned with CRC check stage 1, whose flit register s1_flit_i holds the
//   slots) registers the slot-map decode (class and header flag per slot), each slot's move
//   within its class (the slots of other classes before it, from parallel prefix counts), and
//   the ack and credit fields of the 256B header (DATA flits) or of CTRL slot 0. Stage 2
//   (aligned with CRC stage 2 and the retry receiver's decision) registers the slots with
//   their classes and moves, from which each class's slots are compacted in slot order onto
//   fdi.rx_slot and rx_hdr (a direct select per output at up to 4 slots per flit, else a
//   log-depth network);
//   it registers rx_count, the partner's credit counts (fdi.cred_partner) and the partner's
//   ack or nak (a one-cycle pulse onto ack) only when dec.deliver is high for the flit
//   (rx_count is zero otherwise; the slot register loads regardless). The retry receiver alone
//   rejects flits (destination, reserved slot type); every delivered flit is used here, its
//   slots routed by type. IDLE flits carry no slots.
// Latency: 2 cycles: a flit presented on in in cycle T is on fdi.rx_* in cycle T+2.
// Handshakes: in.ready is tied high (no backpressure); dec.valid/deliver are read in T+1.
// Reset: synchronous; link_reset_i (level) also clears the partner credit counts to zero, as
//   the partner's released counts restart from zero with the link.
module dnb_flit_unpacker #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    // Link reset: partner credit counts to zero
    input logic                                                          link_reset_i,
    // Flits from the RX gearbox (the flit the CRC checker also sees), and the same flit one
    // cycle later from the CRC checker's stage-1 register, which is its stage-1 slot register
    // too (loaded with in.flit whenever in.valid)
          dnb_flit_if.dst                                                in,
    input logic                 [8*dnb_cfg_pkg::flit_max_bytes(CFG)-1:0] s1_flit_i,
    // Retry receiver decision for the flit in stage 1
          dnb_rxdec_if.unpacker                                          dec,
    // FDI: receive slots and partner credit counts
          dnb_fdi_if.adapter_rx                                          fdi,
    // Partner acks and naks to the retry transmitter
          dnb_ack_if.unpacker                                            ack
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned NCL = NUM_CLASSES;
  localparam int unsigned SB = SLOT_BITS;
  localparam int unsigned CB = CRED_CNT_BITS;
  localparam int unsigned FS = flit_slots(CFG);
  localparam int unsigned IW = $clog2(FS + 1);  // slot index and count width
  localparam int unsigned H256_BITS = 8 * H256_BYTES;
  localparam int unsigned H68_BITS = 8 * H68_BYTES;
  localparam int unsigned TYPE_BITS = 3;
  localparam bit HAS256 = fmt256_supported(CFG);

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  assign in.ready = 1'b1;

  // ---------------------------------------------------------------------------------------
  // Stage 1 decode (combinational from the RX gearbox output)
  // ---------------------------------------------------------------------------------------
  logic                                  lay256;
  logic                                  fmt256;
  logic       [             1:0]         kind;
  logic       [FS*TYPE_BITS-1:0]         smap;
  logic       [          FS-1:0][   1:0] cls;  // class of each slot, CL_NONE when empty
  logic       [          FS-1:0]         hdr;
  logic       [          FS-1:0][IW-1:0] idx;  // position of the slot within its class
  logic       [          FS-1:0][IW-1:0] move;  // places the slot moves to the front
  logic       [         NCL-1:0][IW-1:0] cnt;
  h256_t                                 h256;
  h68_t                                  h68;
  ctrl_slot_t                            cslot;
  logic                                  ack_v;
  logic                                  nak_v;
  logic       [    SEQ_BITS-1:0]         ack_s;
  logic       [         NCL-1:0]         cred_v;
  logic       [         NCL-1:0][CB-1:0] cred_n;

  assign lay256 = HAS256 && (in.fmt != FMT_68);
  assign fmt256 = HAS256 && (in.fmt == FMT_256);
  assign h256   = in.flit[H256_BITS-1:0];
  assign h68    = in.flit[H68_BITS-1:0];
  // kind sits at the same bits in both headers (formats section).
  assign kind   = h68.kind;

  always_comb begin
    smap  = lay256 ? (FS * TYPE_BITS)'(h256.slot_map) : (FS * TYPE_BITS)'(h68.slot_map);
    cslot = lay256 ? ctrl_slot_t'(in.flit[H256_BITS+:SB]) : ctrl_slot_t'(in.flit[H68_BITS+:SB]);
  end

  // Fields decoded elsewhere (kind from the flit bits; seq, replay start, stack and protocol
  // IDs by the retry receiver, whose decision alone rejects a flit) or reserved.
  logic unused_fields;
  assign unused_fields = ^{h256.rsvd, h256.seq, h256.proto_id, h256.stack_id, h256.kind,
                           h68.proto_id, h68.stack_id, cslot.rsvd_hi, cslot.replay_seq,
                           cslot.rsvd_lo, cslot.replay_start};

  // Slot types: 2c+1 header, 2c+2 data of class c; 0 empty; 7 reserved (a flit with one is
  // rejected by the retry receiver and never delivered; its slots count as empty here). A
  // slot's position
  // within its class is the count of same-class slots before it: one small population count
  // per slot and class in parallel, not a chain through all slots.
  logic [NCL-1:0][FS-1:0] match;

  always_comb begin
    cls   = '0;
    hdr   = '0;
    match = '0;
    for (int unsigned k = 0; k < FS; k++) begin
      logic [TYPE_BITS-1:0] t;
      t      = smap[TYPE_BITS*k+:TYPE_BITS];
      cls[k] = CL_NONE;
      if ((t != ST_RSVD) && (t != ST_EMPTY)) begin
        cls[k]           = 2'((t - 3'd1) >> 1);
        hdr[k]           = t[0];
        match[cls[k]][k] = 1'b1;
      end
    end
  end

  always_comb begin
    idx = '0;
    for (int unsigned k = 1; k < FS; k++) begin
      logic [FS-1:0] lower;
      lower = (FS'(1) << k) - FS'(1);
      for (int unsigned c = 0; c < NCL; c++) begin
        if (match[c][k]) begin
          idx[k] = IW'($countones(match[c] & lower));
        end
      end
    end
  end

  // The compaction moves each slot towards the front by the slots of other classes before it.
  for (genvar k = 0; k < FS; k++) begin : g_dist
    assign move[k] = IW'(k) - idx[k];
  end

  for (genvar c = 0; c < NCL; c++) begin : g_cnt
    assign cnt[c] = IW'($countones(match[c]));
  end

  // Acks and credits: CTRL slot 0, or the 256B header.
  always_comb begin
    ack_v  = 1'b0;
    nak_v  = 1'b0;
    ack_s  = '0;
    cred_v = '0;
    cred_n = '0;
    if (kind == FK_CTRL) begin
      nak_v = cslot.nak;
      ack_v = cslot.ack_valid && !cslot.nak;
      ack_s = cslot.ack_seq;
      if (cslot.cred_valid) begin
        cred_v         = '1;
        cred_n[CL_REQ] = cslot.cred_req;
        cred_n[CL_RSP] = cslot.cred_rsp;
        cred_n[CL_STR] = cslot.cred_str;
      end
    end else if ((kind == FK_DATA) && fmt256) begin
      // IDLE flits carry no ack state (the retry transmitter does not fill their header).
      nak_v = (h256.ack_kind == ACK_NAK);
      ack_v = (h256.ack_kind == ACK_ACK);
      ack_s = h256.ack_seq;
      if (h256.cred_class != CL_NONE) begin
        cred_v[h256.cred_class] = 1'b1;
        cred_n[h256.cred_class] = h256.cred_count;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------------------
  logic                        s1_valid_q;
  logic                        s1_lay256_q;
  logic [      FS-1:0][SB-1:0] s1_slot;
  logic [         1:0]         s1_kind_q;
  logic [      FS-1:0][   1:0] s1_cls_q;
  logic [      FS-1:0]         s1_hdr_q;
  logic [      FS-1:0][IW-1:0] s1_move_q;
  logic [     NCL-1:0][IW-1:0] s1_cnt_q;
  logic                        s1_ack_q;
  logic                        s1_nak_q;
  logic [SEQ_BITS-1:0]         s1_seq_q;
  logic [     NCL-1:0]         s1_cred_v_q;
  logic [     NCL-1:0][CB-1:0] s1_cred_n_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in.valid;
    end
  end

  // Stage-1 datapath register with a load enable (a gated clock in synthesis); its fields
  // are qualified by s1_valid_q.
  localparam int unsigned S1Bits = 1 + 2 + FS * 2 + FS + FS * IW + NCL * IW + 1 + 1 + SEQ_BITS +
      NCL + NCL * CB;

  dnb_tech_reg_en #(
      .WIDTH(S1Bits)
  ) u_s1_reg (
      .clk_i(clk_i),
      .en_i(in.valid),
      .d_i({lay256, kind, cls, hdr, move, cnt, ack_v, nak_v, ack_s, cred_v, cred_n}),
      .q_o({
        s1_lay256_q,
        s1_kind_q,
        s1_cls_q,
        s1_hdr_q,
        s1_move_q,
        s1_cnt_q,
        s1_ack_q,
        s1_nak_q,
        s1_seq_q,
        s1_cred_v_q,
        s1_cred_n_q
      })
  );

  // The flit's slots, from the CRC checker's stage-1 register at the layout's slot base; its
  // header and CRC bits are decoded from in (above) and not read here (lint waiver).
  logic unused_s1_flit;
  assign unused_s1_flit = ^s1_flit_i;

  always_comb begin
    s1_slot = '0;
    if (s1_lay256_q) begin
      for (int unsigned k = 0; k < FS; k++) begin
        s1_slot[k] = s1_flit_i[H256_BITS+SB*k+:SB];
      end
    end else begin
      for (int unsigned k = 0; k < SLOTS68; k++) begin
        s1_slot[k] = s1_flit_i[H68_BITS+SB*k+:SB];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: gated by the retry receiver's decision
  // ---------------------------------------------------------------------------------------
  logic                                take;  // the flit is delivered
  logic                                take_data;
  logic [     NCL-1:0][FS-1:0][SB-1:0] cmp_slot;
  logic [     NCL-1:0][FS-1:0]         cmp_hdr;
  logic [     NCL-1:0][IW-1:0]         rx_count_q;
  logic [      FS-1:0][SB-1:0]         s2_slot_q;
  logic [      FS-1:0][   1:0]         s2_cls_q;
  logic [      FS-1:0]                 s2_hdr_q;
  logic [      FS-1:0][IW-1:0]         s2_move_q;
  logic [     NCL-1:0][CB-1:0]         cred_q;
  logic                                ack_q;
  logic                                nak_q;
  logic [SEQ_BITS-1:0]                 seq_q;

  assign take      = s1_valid_q && dec.valid && dec.deliver;
  assign take_data = take && (s1_kind_q == FK_DATA);

  // The stage-2 register holds the flit's slots with their classes and moves, and the
  // compaction below is combinational from it onto fdi.rx_slot: a register of FS slots
  // instead of one of NCL x FS compacted slots. The network is CS levels of a two-input
  // AND-OR per bit, selected by register bits only, ahead of the protocol RX bridge's pool
  // write. The register loads for every flit in stage 1, not only for delivered ones: the
  // retry receiver's decision arrives late in the cycle (after CRC stage 2) and gates only
  // rx_count, so it never fans out to the enable of the wide slot register.
  dnb_tech_reg_en #(
      .WIDTH(FS * (SB + 2 + 1 + IW))
  ) u_s2_reg (
      .clk_i(clk_i),
      .en_i (s1_valid_q),
      .d_i  ({s1_slot, s1_cls_q, s1_hdr_q, s1_move_q}),
      .q_o  ({s2_slot_q, s2_cls_q, s2_hdr_q, s2_move_q})
  );

  // Compaction: output j of class c is the slot of class c at position j. With few slots
  // per flit a direct select per output (below); otherwise per class a log-depth network of
  // CS stages: in stage s every slot of the class whose move (the
  // slots of other classes before it) has bit s set moves 2^s places towards the front. Taking
  // the move bits from the lowest up, no two slots ever meet in one place, so each place
  // takes the slot from 2^s places behind or keeps its own (an AND-OR of two per bit); a
  // place that receives no slot of the class is zero.
  localparam int unsigned CS = (FS > 1) ? $clog2(FS) : 1;
  // Up to this many slots per flit each output selects its slot directly from the slots at
  // and behind it (at most FS inputs, AND-OR by register bits), fewer cells than the network.
  localparam int unsigned DIRECT_MAX_SLOTS = 4;

  if (FS <= DIRECT_MAX_SLOTS) begin : g_direct
    for (genvar c = 0; c < NCL; c++) begin : g_cmp
      for (genvar j = 0; j < FS; j++) begin : g_out
        always_comb begin
          cmp_slot[c][j] = '0;
          cmp_hdr[c][j]  = 1'b0;
          for (int unsigned k = j; k < FS; k++) begin
            // Slot k is the class's slot j when it moves k - j places to the front.
            if ((s2_cls_q[k] == 2'(c)) && (s2_move_q[k] == IW'(k - j))) begin
              cmp_slot[c][j] = cmp_slot[c][j] | s2_slot_q[k];
              cmp_hdr[c][j]  = cmp_hdr[c][j] | s2_hdr_q[k];
            end
          end
        end
      end
    end
  end else begin : g_network
    for (genvar c = 0; c < NCL; c++) begin : g_cmp
      logic [CS:0][FS-1:0][SB-1:0] net_slot;
      logic [CS:0][FS-1:0]         net_hdr;
      logic [CS:0][FS-1:0]         net_valid;
      logic [CS:0][FS-1:0][IW-1:0] net_move;

      for (genvar k = 0; k < FS; k++) begin : g_in
        assign net_valid[0][k] = (s2_cls_q[k] == 2'(c));
        assign net_slot[0][k]  = s2_slot_q[k];
        assign net_hdr[0][k]   = s2_hdr_q[k];
        assign net_move[0][k]  = s2_move_q[k];
      end

      for (genvar s = 0; s < CS; s++) begin : g_stage
        for (genvar p = 0; p < FS; p++) begin : g_place
          logic from_up;
          logic stay;

          if (p + (1 << s) < FS) begin : g_up
            localparam int unsigned Up = p + (1 << s);
            assign from_up = net_valid[s][Up] && net_move[s][Up][s];
            assign net_slot[s+1][p] = ({SB{from_up}} & net_slot[s][Up]) |
                                      ({SB{stay}} & net_slot[s][p]);
            assign net_hdr[s+1][p] = (from_up && net_hdr[s][Up]) || (stay && net_hdr[s][p]);
            assign net_move[s+1][p] = from_up ? net_move[s][Up] : net_move[s][p];
          end else begin : g_last
            assign from_up          = 1'b0;
            assign net_slot[s+1][p] = {SB{stay}} & net_slot[s][p];
            assign net_hdr[s+1][p]  = stay && net_hdr[s][p];
            assign net_move[s+1][p] = net_move[s][p];
          end
          assign stay = net_valid[s][p] && !net_move[s][p][s];
          assign net_valid[s+1][p] = from_up || stay;
        end
      end

      assign cmp_slot[c] = net_slot[CS];
      assign cmp_hdr[c]  = net_hdr[CS];

      // The last stage's valid flags and moves are not needed: an empty place is zero already.
      logic unused_net;
      assign unused_net = ^{net_valid[CS], net_move[CS]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_count_q <= '0;
      ack_q      <= 1'b0;
      nak_q      <= 1'b0;
    end else begin
      rx_count_q <= take_data ? s1_cnt_q : '0;
      ack_q      <= take && s1_ack_q;
      nak_q      <= take && s1_nak_q;
    end
  end


  always_ff @(posedge clk_i) begin
    if (take && (s1_ack_q || s1_nak_q)) begin
      seq_q <= s1_seq_q;
    end
  end

  for (genvar c = 0; c < NCL; c++) begin : g_cred
    always_ff @(posedge clk_i) begin
      if (!rst_ni || link_reset_i) begin
        cred_q[c] <= '0;
      end else if (take && s1_cred_v_q[c]) begin
        cred_q[c] <= s1_cred_n_q[c];
      end
    end
  end

  assign fdi.rx_count     = rx_count_q;
  assign fdi.rx_slot      = cmp_slot;
  assign fdi.rx_hdr       = cmp_hdr;
  assign fdi.cred_partner = cred_q;
  assign ack.rx_ack_valid = ack_q;
  assign ack.rx_nak_valid = nak_q;
  assign ack.rx_ack_seq   = seq_q;
  assign ack.rx_nak_seq   = seq_q;

endmodule
