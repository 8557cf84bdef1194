// dnb_prot_tx_stream: stream class of the protocol TX bridge (AXI clock domain).
//
// Function: AXI4-Stream beats are grouped (dnb_prot_tx_group) into messages of up to 8
//   consecutive beats of one TDEST ending at TLAST: an SH header (TDEST, beat count, TLAST,
//   valid bytes of the last beat, TUSER of each beat) and the beats. A message's first item is
//   its first beat led by the SH header (lead count 1), then one beat item per beat, one item
//   per cycle into the asynchronous FIFO towards the link clock side.
// TKEEP: all ones on a beat without TLAST, contiguous from byte 0 on a TLAST beat; any other
//   pattern is carried as all ones and raises err_proto_o for one cycle.
// Link loss: while live_i is low every message is dropped as it is sent (TREADY stays high).
//   A packet cut by the loss (a message without TLAST sent, or a message of it dropped) has
//   the rest of its messages dropped up to its TLAST, even once the link is live again.
// Latency: the first beat of a message to its item (with the SH header) 2 cycles at the
//   earliest (input register; group, whose data FIFO passes a beat into an empty FIFO in one
//   cycle).
// Throughput: one beat per cycle accepted; a message of n beats takes n items.
// Handshakes: valid/ready everywhere; item_* hold until item_ready_i.
module dnb_prot_tx_stream #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (AXI clock domain)
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Link state from the RX bridge
    input  logic                                          live_i,
    // AXI4-Stream input
           dnb_axis_if.dst                                s_axis,
    // Unsupported TKEEP pattern seen (one-cycle event)
    output logic                                          err_proto_o,
    // Stream class items towards the link clock side
    output logic                                          item_valid_o,
    input  logic                                          item_ready_i,
    output logic                                          item_hdr_o,
    output logic           [    CFG.STREAM_DATA_BITS-1:0] item_data_o,
    output logic           [dnb_pkg::LEAD_COUNT_BITS-1:0] item_lead_count_o,
    output logic           [  dnb_cfg_pkg::SLOT_BITS-1:0] item_lead_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned DW = CFG.STREAM_DATA_BITS;
  localparam int unsigned KW = DW / 8;
  localparam int unsigned KeyBits = CFG.STREAM_DEST_BITS;
  localparam int unsigned UW = CFG.STREAM_USER_BITS;
  localparam int unsigned EndBits = 8;  // valid bytes of the last beat minus one
  localparam int unsigned CntBits = $clog2(MAX_GROUP_BEATS + 1);
  localparam int unsigned DescBits = KeyBits + CntBits + 1 + MAX_GROUP_BEATS * UW + EndBits;
  localparam int unsigned InBits = DW + KW + 1 + KeyBits + UW;
  localparam int unsigned SDepth = 16;  // stream beats waiting: two full groups
  localparam int unsigned KeyIdxBits = $clog2(KW);

  if (UW != 8) begin : g_chk_user
    $error("dnb_prot_tx_stream: the SH header carries 8 TUSER bits per beat");
  end
  if (KeyBits > 8) begin : g_chk_dest
    $error("dnb_prot_tx_stream: the SH header carries at most 8 TDEST bits");
  end

  // Input register and TKEEP check ------------------------------------------------------------
  logic               s_valid;
  logic               s_ready;
  logic [ InBits-1:0] s_q;
  logic [     DW-1:0] s_data;
  logic [     KW-1:0] s_keep;
  logic               s_last;
  logic [KeyBits-1:0] s_dest;
  logic [     UW-1:0] s_user;

  // Input register: one entry. TREADY is "empty, or the group takes the beat": the group's
  // ready is from its registers only (its data FIFO's full flag and its descriptor count),
  // so TREADY depends on registers alone and no skid entry is needed to cut the path.
  dnb_reg_slice #(
      .WIDTH(InBits)
  ) u_in_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axis.t_valid),
      .in_ready_o (s_axis.t_ready),
      .in_data_i  ({s_axis.t_dest, s_axis.t_user, s_axis.t_last, s_axis.t_keep, s_axis.t_data}),
      .out_valid_o(s_valid),
      .out_ready_i(s_ready),
      .out_data_o (s_q)
  );

  assign {s_dest, s_user, s_last, s_keep, s_data} = s_q;

  logic                  keep_all;
  logic                  keep_contig;
  logic [        KW-1:0] keep_top;  // one-hot: highest kept byte of a contiguous TKEEP
  logic [KeyIdxBits-1:0] keep_top_idx;
  logic                  keep_bad;
  logic [   EndBits-1:0] end_bytes;

  assign keep_all = &s_keep;
  // Contiguous from byte 0: byte 0 kept and no kept byte above a dropped one.
  assign keep_contig = s_keep[0] && ((({1'b0, s_keep[KW-1:1]}) & ~s_keep) == '0);
  assign keep_top = s_keep & ~{1'b0, s_keep[KW-1:1]};
  assign keep_bad = s_last ? !keep_contig : !keep_all;

  // One-hot to index by OR trees (no priority chain).
  always_comb begin
    keep_top_idx = '0;
    for (int unsigned i = 0; i < KW; i++) begin
      if (keep_top[i]) begin
        keep_top_idx = keep_top_idx | KeyIdxBits'(i);
      end
    end
  end

  assign end_bytes   = (s_last && !keep_bad) ? EndBits'(keep_top_idx) : EndBits'(KW - 1);
  assign err_proto_o = s_valid && s_ready && keep_bad;

  // Grouping ---------------------------------------------------------------------------------
  logic                desc_valid;
  logic                desc_take;
  logic [DescBits-1:0] desc;
  logic                sd_valid;
  logic                sd_take;
  logic [      DW-1:0] sd_data;
  logic                demand;

  dnb_prot_tx_group #(
      .DATA_BITS(DW),
      .KEY_BITS (KeyBits),
      .USER_BITS(UW),
      .END_BITS (EndBits),
      .DEPTH    (SDepth)
  ) u_group (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (s_valid),
      .in_ready_o  (s_ready),
      .in_key_i    (s_dest),
      .in_last_i   (s_last),
      .in_user_i   (s_user),
      .in_end_i    (end_bytes),
      .in_data_i   (s_data),
      .demand_i    (demand),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_take),
      .desc_o      (desc),
      .data_valid_o(sd_valid),
      .data_ready_i(sd_take),
      .data_o      (sd_data)
  );

  logic [           KeyBits-1:0] d_dest;
  logic [           CntBits-1:0] d_beats;
  logic                          d_last;
  logic [MAX_GROUP_BEATS*UW-1:0] d_user;
  logic [           EndBits-1:0] d_end;

  assign {d_dest, d_beats, d_last, d_user, d_end} = desc;

  // Message sender ----------------------------------------------------------------------------
  logic                 busy_q;
  logic [  CntBits-1:0] rem_q;
  logic                 dead_q;
  logic                 sel_hdr;
  logic                 sel_beat;
  logic                 sel_dead;
  logic                 out_in_valid;
  logic                 out_in_ready;
  logic                 taken;
  logic [SLOT_BITS-1:0] sh_slot;

  // The SH header waits for its first beat (a descriptor is pushed only once its beats are in
  // the data FIFO) and both leave as one item.
  assign sel_beat = busy_q && sd_valid;
  assign sel_hdr  = !busy_q && desc_valid && sd_valid;
  // A header offered and not taken stays offered (hold_q) even if the link state changes.
  logic hold_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= out_in_valid && !out_in_ready;
    end
  end

  // Packets cut by a link loss: open_q marks TDESTs whose packet has sent a message without
  // TLAST (the partner holds an open packet); when live_i falls they become cut (cut_q), and
  // every later message of a cut TDEST is dropped up to and including its TLAST, so the tail
  // of a cut packet never reaches the partner as a packet of its own (the partner closes the
  // open packet itself on the loss).
  localparam int unsigned NDest = 1 << KeyBits;

  logic [NDest-1:0] open_q;
  logic [NDest-1:0] cut_q;

  assign sel_dead = busy_q ? dead_q : (!hold_q && (!live_i || cut_q[d_dest]));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
      cut_q  <= '0;
    end else begin
      if (!live_i) begin
        open_q <= '0;
        cut_q  <= cut_q | open_q;
      end
      // A message taken while live_i is low or its TDEST is cut belongs to a cut packet, also
      // when it is sent because its header was already offered (hold_q): it leaves the TDEST
      // cut up to its TLAST, never open (a held header is not withdrawn, so sel_dead is low).
      if (desc_take && (!live_i || cut_q[d_dest])) begin
        open_q[d_dest] <= 1'b0;
        cut_q[d_dest]  <= !d_last;
      end else if (desc_take) begin
        open_q[d_dest] <= !d_last;
      end
    end
  end
  assign taken = (sel_beat || sel_hdr) && (sel_dead || out_in_ready);
  assign out_in_valid = (sel_beat || sel_hdr) && !sel_dead;
  assign desc_take = sel_hdr && taken;
  assign sd_take = (sel_beat || sel_hdr) && taken;
  assign demand = !busy_q;

  always_comb begin
    slot_sh_t s;
    s            = '0;
    s.msg        = MSG_SH;
    s.tdest      = 8'(d_dest);
    s.beats      = 4'(d_beats);
    s.last       = d_last;
    s.last_bytes = d_end;
    s.tuser      = 64'(d_user);
    sh_slot      = s;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      rem_q  <= '0;
      dead_q <= 1'b0;
    end else if (desc_take) begin
      busy_q <= (d_beats != CntBits'(1));
      rem_q  <= d_beats - CntBits'(1);
      dead_q <= sel_dead;
    end else if (sd_take) begin
      busy_q <= (rem_q != CntBits'(1));
      rem_q  <= rem_q - CntBits'(1);
    end
  end

  // The asynchronous FIFO towards the link clock takes the item directly: its ready is a
  // registered flag and its storage is the register, so no output register is needed here.
  assign item_valid_o      = out_in_valid;
  assign out_in_ready      = item_ready_i;
  // Every stream item is a beat item; a message's first carries the SH header.
  assign item_hdr_o        = 1'b0;
  assign item_data_o       = sd_data;
  assign item_lead_count_o = (dnb_pkg::LEAD_COUNT_BITS)'(sel_hdr);
  // Zero lead slot on other items, so that a held item's whole payload is stable.
  assign item_lead_o       = sel_hdr ? sh_slot : '0;

endmodule
