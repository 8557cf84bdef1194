// dnb_prot_rx_stream: stream class of the protocol RX bridge (AXI clock domain).
//
// Function: one item per cycle from the stream class FIFO, in order. An SH header opens a
//   group (TDEST, beat count, TLAST, valid bytes of the last beat, TUSER per beat); each beat
//   gives one AXI4-Stream beat with that TDEST and its TUSER; the group's last beat carries
//   TLAST when the header says so, with TKEEP = the first last_bytes+1 bytes, and every other
//   beat TKEEP all ones. The group's first beat may come in the SH header's item (item_lead_i):
//   it takes its fields from the header directly. Beats leave through an output register. A header
//   with an unknown code, a header inside a group or a beat outside one is dropped (the whole
//   item) and raises err_proto_o.
// Link loss: while link_up_i is low items are dropped and the open group is abandoned; every
//   packet left open on m_axis (last beat without TLAST) is closed by an abort beat (TLAST,
//   TKEEP zero, TUSER all ones, err_cut_o), and received items wait until all are closed.
// Latency: item to TVALID 1 cycle.
// Handshakes: valid/ready.
module dnb_prot_rx_stream #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (AXI clock domain)
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Link state, synchronized to aclk
    input  logic                                        link_up_i,
    // Stream class items from the link clock side
    input  logic                                        item_valid_i,
    output logic                                        item_ready_o,
    input  logic                                        item_hdr_i,
    input  logic                                        item_lead_i,
    input  logic           [dnb_cfg_pkg::SLOT_BITS-1:0] item_lead_slot_i,
    input  logic           [  CFG.STREAM_DATA_BITS-1:0] item_data_i,
    // AXI4-Stream output
           dnb_axis_if.src                              m_axis,
    // Protocol error; packet closed after a link loss (one-cycle events)
    output logic                                        err_proto_o,
    output logic                                        err_cut_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned DW = CFG.STREAM_DATA_BITS;
  localparam int unsigned KW = DW / 8;
  localparam int unsigned DB = CFG.STREAM_DEST_BITS;
  localparam int unsigned UW = CFG.STREAM_USER_BITS;
  localparam int unsigned CntBits = $clog2(MAX_GROUP_BEATS + 1);
  localparam int unsigned OutBits = DW + KW + 1 + DB + UW;

  if (UW != 8) begin : g_chk_user
    $error("dnb_prot_rx_stream: the SH header carries 8 TUSER bits per beat");
  end
  if (DB > 8) begin : g_chk_dest
    $error("dnb_prot_rx_stream: the SH header carries at most 8 TDEST bits");
  end

  // The header is the slot of a header item, or the lead of a beat item.
  slot_sh_t sh;
  logic     has_hdr;
  logic     has_beat;
  logic     is_sh;
  logic     lead_beat;  // the beat of this item is its own SH header's first

  assign sh = slot_sh_t'(item_hdr_i ? item_data_i[SLOT_BITS-1:0] : item_lead_slot_i);
  assign has_hdr = item_hdr_i || item_lead_i;
  assign has_beat = !item_hdr_i;
  assign is_sh = has_hdr && (sh.msg == MSG_SH);
  assign lead_beat = has_beat && is_sh;

  logic               grp_q;
  logic [CntBits-1:0] rem_q;
  logic [CntBits-2:0] idx_q;  // beat index within the group
  logic               last_q;
  logic [     DB-1:0] dest_q;
  logic [   8*UW-1:0] user_q;
  logic [     KW-1:0] keep_last_q;
  logic [     KW-1:0] keep_dec;
  logic               out_ready;
  logic               take_hdr;
  logic               take_beat;
  logic               take_bad;
  logic               final_beat;

  // Packets cut by a link loss ------------------------------------------------------------------
  // open_q marks TDESTs whose last beat on m_axis had no TLAST. From the loss on (closing_q),
  // a scan closes each open packet with one beat of TLAST, TKEEP zero and TUSER all ones (the
  // abort beat; no other beat has TLAST with TKEEP zero); received items wait, once the link
  // is up again, until every open packet is closed.
  localparam int unsigned NDest = 1 << DB;

  logic [NDest-1:0] open_q;
  logic             closing_q;
  logic [   DB-1:0] scan_q;
  logic             close_beat;
  logic             run;

  assign run = link_up_i && !closing_q;
  assign close_beat = closing_q && open_q[scan_q] && out_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      closing_q <= 1'b0;
      scan_q    <= '0;
    end else begin
      if (!link_up_i) begin
        closing_q <= 1'b1;
      end else if (open_q == '0) begin
        closing_q <= 1'b0;
      end
      if (closing_q && (!open_q[scan_q] || out_ready)) begin
        scan_q <= scan_q + 1'b1;
      end
    end
  end

  assign err_cut_o = close_beat;

  // Well-formed items: SH alone, SH with its group's first beat (not for an SH of zero
  // beats), or a beat inside an open group.
  logic               well_formed;
  logic [CntBits-1:0] beat_rem;  // the beat's group's beats left, this beat included
  logic [CntBits-2:0] beat_idx;
  logic               beat_last;
  logic [     DB-1:0] beat_dest;

  assign well_formed = !grp_q ? ((is_sh && !has_beat) || (lead_beat && (sh.beats != '0)))
                              : (has_beat && !has_hdr);
  assign take_hdr = run && item_valid_i && well_formed && is_sh && (!has_beat || out_ready);
  assign take_beat = run && item_valid_i && well_formed && has_beat && out_ready;
  assign take_bad = run && item_valid_i && !well_formed;
  assign item_ready_o = !link_up_i || take_hdr || take_beat || take_bad;
  assign err_proto_o = take_bad;
  assign beat_rem = lead_beat ? CntBits'(sh.beats) : rem_q;
  assign beat_idx = lead_beat ? '0 : idx_q;
  assign beat_last = lead_beat ? sh.last : last_q;
  assign beat_dest = lead_beat ? DB'(sh.tdest) : dest_q;
  assign final_beat = (beat_rem == CntBits'(1));

  for (genvar i = 0; i < KW; i++) begin : g_keep
    assign keep_dec[i] = (i <= int'(sh.last_bytes));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grp_q <= 1'b0;
      rem_q <= '0;
      idx_q <= '0;
    end else if (!link_up_i) begin
      grp_q <= 1'b0;
    end else if (take_beat) begin
      grp_q <= !final_beat;
      rem_q <= beat_rem - CntBits'(1);
      idx_q <= beat_idx + 1'b1;
    end else if (take_hdr) begin
      grp_q <= (sh.beats != '0);
      rem_q <= CntBits'(sh.beats);
      idx_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_hdr) begin
      last_q      <= sh.last;
      dest_q      <= DB'(sh.tdest);
      user_q      <= sh.tuser;
      keep_last_q <= keep_dec;
    end
  end

  logic               o_last;
  logic [     KW-1:0] o_keep;
  logic [     UW-1:0] o_user;
  logic [OutBits-1:0] o_data;

  assign o_last = final_beat && beat_last;
  assign o_keep = !o_last ? '1 : (lead_beat ? keep_dec : keep_last_q);
  assign o_user = lead_beat ? sh.tuser[UW-1:0] : user_q[UW*idx_q+:UW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (close_beat) begin
      open_q[scan_q] <= 1'b0;
    end else if (take_beat) begin
      open_q[beat_dest] <= !o_last;
    end
  end

  logic [OutBits-1:0] o_in;

  assign o_in = close_beat ? {scan_q, {UW{1'b1}}, 1'b1, {KW{1'b0}}, {DW{1'b0}}}
                           : {beat_dest, o_user, o_last, o_keep, item_data_i};

  // Output register: m_axis.t_ready reaches the take decision through one gate (the FIFO's
  // read-ahead stage is the buffer in front of it, dnb_reg_slice).
  dnb_reg_slice #(
      .WIDTH(OutBits)
  ) u_out_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take_beat || close_beat),
      .in_ready_o (out_ready),
      .in_data_i  (o_in),
      .out_valid_o(m_axis.t_valid),
      .out_ready_i(m_axis.t_ready),
      .out_data_o (o_data)
  );

  assign {m_axis.t_dest, m_axis.t_user, m_axis.t_last, m_axis.t_keep, m_axis.t_data} = o_data;

  logic unused;
  assign unused = ^{sh.rsvd, sh.tdest};

endmodule
