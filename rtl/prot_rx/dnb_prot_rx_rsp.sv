// dnb_prot_rx_rsp: response class of the protocol RX bridge (AXI clock domain): B and R on the
// local AXI4 subordinate port, and the link-loss drain.
//
// Function: B and R apart, each with its own input and skid buffer, so neither waits for the
//   other. Each B from the B queue (b_*) gives a B with the original ID from the tracker
//   (wr_done). One item per cycle from the response class FIFO, in order: an R header opens a
//   group whose beats give R beats with the original ID and RLAST from the tracker (rd_beat,
//   one per beat); a first beat in the R header's item (item_lead_i) takes its tag and RESP.
// Link loss: drain mode starts when link_up_i is low. Items and B's are dropped, the open group
//   is abandoned (the tracker still knows each read's remaining beats) and every outstanding
//   request is pulled once from the tracker: a read gives its remaining beats with SLVERR and
//   RLAST on the last, a write one B with SLVERR, taken only while w_open_i is low (every
//   tracked write has its W beats, so the B follows the last W beat). Reads and writes are
//   drained on separate tracker ports into the separate R and B outputs, so a SoC that holds
//   RREADY until it sees BVALID (or BREADY until RVALID) gets both, as outside a drain. Drain
//   mode ends once the link is up and the tracker is empty; until then live_o is low (the TX
//   bridge drops new requests, whose responses the drain gives) and, with the link up, hold_o
//   stops new requests so that the drain can finish. err_linkloss_o pulses once per drain
//   period, at its first SLVERR answer.
// Latency: item or B to B/R valid 1 cycle (skid buffer).
// Handshakes: valid/ready; rd_drain_ready and wr_drain_ready are one-cycle pulses that each
//   retire one request.
module dnb_prot_rx_rsp #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (AXI clock domain)
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Link state, synchronized to aclk
    input  logic                                                 link_up_i,
    // From the TX bridge: writes held by the tracker still owe W beats
    input  logic                                                 w_open_i,
    // To the TX bridge: requests go to the link; hold new requests
    output logic                                                 live_o,
    output logic                                                 hold_o,
    // Response class items from the link clock side
    input  logic                                                 item_valid_i,
    output logic                                                 item_ready_o,
    input  logic                                                 item_hdr_i,
    input  logic                                                 item_lead_i,
    input  logic                [    dnb_cfg_pkg::SLOT_BITS-1:0] item_lead_slot_i,
    input  logic                [         CFG.AXI_DATA_BITS-1:0] item_data_i,
    // B responses from the B queue (tag and BRESP)
    input  logic                                                 b_valid_i,
    output logic                                                 b_ready_o,
    input  logic                [dnb_cfg_pkg::tag_bits(CFG)-1:0] b_tag_i,
    input  logic                [                           1:0] b_resp_i,
    // AXI4 subordinate port, responses
           dnb_axi_if.sub_rsp                                    s_axi,
    // Tracker completion and drain
           dnb_trk_if.rx_bridge                                  trk,
    // Events (one cycle): link-loss drain started; header with an unknown message code
    output logic                                                 err_linkloss_o,
    output logic                                                 err_proto_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned IDW = CFG.AXI_ID_BITS;
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned CntBits = $clog2(MAX_GROUP_BEATS + 1);
  localparam int unsigned BBits = IDW + 2;
  localparam int unsigned RBits = IDW + DW + 3;
  localparam int unsigned BeatBits = 9;

  // Drain mode ------------------------------------------------------------------------------
  logic drain_q;
  logic dg_busy_q;  // drain generator sending a read's beats
  logic drain_mode;

  assign drain_mode = drain_q || !link_up_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (!link_up_i) begin
      drain_q <= 1'b1;
    end else if (trk.drain_empty && !dg_busy_q) begin
      drain_q <= 1'b0;
    end
  end

  assign live_o = !drain_mode;
  assign hold_o = link_up_i && drain_q;

  logic drain_answer;  // a drained request is answered in this cycle

  // One event per drain period, at its first SLVERR answer (also for requests that arrive
  // while the link is down with nothing outstanding when it fell).
  logic loss_logged_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !drain_mode) begin
      loss_logged_q <= 1'b0;
    end else if (drain_answer) begin
      loss_logged_q <= 1'b1;
    end
  end

  assign err_linkloss_o = drain_answer && !loss_logged_q;

  // Item decode -------------------------------------------------------------------------------
  // The header is the slot of a header item, or the lead of a beat item.
  slot_r_t hs;
  logic    has_hdr;
  logic    has_beat;
  logic    is_r;

  assign hs = slot_r_t'(item_hdr_i ? item_data_i[SLOT_BITS-1:0] : item_lead_slot_i);
  assign has_hdr = item_hdr_i || item_lead_i;
  assign has_beat = !item_hdr_i;
  assign is_r = has_hdr && (hs.msg == MSG_R);

  logic               grp_q;  // an R group is open
  logic [     TW-1:0] grp_tag_q;
  logic [        1:0] grp_resp_q;
  logic [CntBits-1:0] grp_rem_q;
  logic               b_in_valid;
  logic               b_in_ready;
  logic [  BBits-1:0] b_in;
  logic               r_in_valid;
  logic               r_in_ready;
  logic [  RBits-1:0] r_in;
  logic               take_b;
  logic               take_rh;
  logic               take_beat;
  logic               take_bad;
  logic               lead_beat;  // the beat of this item is its own R header's first
  logic [     TW-1:0] beat_tag;
  logic [        1:0] beat_resp;
  logic [CntBits-1:0] beat_rem;  // the beat's group's beats left, this beat included

  // Well-formed items: R alone, R with its group's first beat (an R header of zero beats with
  // a beat is malformed), or a beat inside an open group. Anything else, another header (B
  // headers never reach this FIFO), a header inside a group or a beat outside one, is a
  // protocol error and dropped whole.
  logic               well_formed;

  assign lead_beat = has_beat && is_r;
  assign well_formed = !grp_q ? ((is_r && !has_beat) || (lead_beat && (hs.beats != '0)))
                              : (has_beat && !has_hdr);
  assign take_b = !drain_mode && b_valid_i && b_in_ready;
  assign b_ready_o = drain_mode || take_b;
  assign take_rh = !drain_mode && item_valid_i && well_formed && is_r && (!has_beat || r_in_ready);
  assign take_beat = !drain_mode && item_valid_i && well_formed && has_beat && r_in_ready;
  assign take_bad = !drain_mode && item_valid_i && !well_formed;
  assign item_ready_o = drain_mode || take_rh || take_beat || take_bad;
  assign err_proto_o = take_bad;
  assign beat_tag = lead_beat ? TW'(hs.tag) : grp_tag_q;
  assign beat_resp = lead_beat ? hs.resp : grp_resp_q;
  assign beat_rem = lead_beat ? CntBits'(hs.beats) : grp_rem_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grp_q     <= 1'b0;
      grp_rem_q <= '0;
    end else if (drain_mode) begin
      grp_q <= 1'b0;
    end else if (take_beat) begin
      grp_q     <= (beat_rem != CntBits'(1));
      grp_rem_q <= beat_rem - CntBits'(1);
    end else if (take_rh) begin
      grp_q     <= (hs.beats != '0);
      grp_rem_q <= CntBits'(hs.beats);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_rh) begin
      grp_tag_q  <= TW'(hs.tag);
      grp_resp_q <= hs.resp;
    end
  end

  // Tracker completion.
  assign trk.wr_done = take_b;
  assign trk.wr_done_tag = b_tag_i;
  assign trk.rd_beat = take_beat;
  assign trk.rd_beat_tag = beat_tag;

  // Drain generators ----------------------------------------------------------------------
  // Reads: one read at a time gives its remaining beats on R (dg_busy_q). Writes: one B per
  // cycle with room in the B output register. Neither waits for the other's output.
  logic [     IDW-1:0] dg_id_q;
  logic [BeatBits-1:0] dg_rem_q;
  logic                dg_take_rd;
  logic                dg_take_wr;
  logic                dg_beat;

  assign dg_take_rd = drain_mode && !dg_busy_q && trk.rd_drain_valid;
  assign dg_take_wr = drain_mode && trk.wr_drain_valid && !w_open_i && b_in_ready;
  assign trk.rd_drain_ready = dg_take_rd;
  assign trk.wr_drain_ready = dg_take_wr;
  assign drain_answer = dg_take_rd || dg_take_wr;
  assign dg_beat = dg_busy_q && r_in_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dg_busy_q <= 1'b0;
      dg_rem_q  <= '0;
    end else if (dg_take_rd) begin
      dg_busy_q <= 1'b1;
      dg_rem_q  <= trk.rd_drain_beats;
    end else if (dg_beat) begin
      dg_busy_q <= (dg_rem_q > BeatBits'(1));
      dg_rem_q  <= dg_rem_q - BeatBits'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (dg_take_rd) begin
      dg_id_q <= trk.rd_drain_id;
    end
  end

  // Output channels ---------------------------------------------------------------------------
  assign b_in_valid = take_b || dg_take_wr;
  assign b_in = dg_take_wr ? {trk.wr_drain_id, AXI_RESP_SLVERR} : {trk.wr_done_id, b_resp_i};
  assign r_in_valid = take_beat || dg_busy_q;
  assign r_in = dg_busy_q ? {dg_id_q, AXI_RESP_SLVERR, (dg_rem_q <= BeatBits'(1)), {DW{1'b0}}}
                          : {trk.rd_beat_id, beat_resp, trk.rd_beat_last, item_data_i};

  dnb_skid_buffer #(
      .WIDTH(BBits)
  ) u_b_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_in_valid),
      .in_ready_o (b_in_ready),
      .in_data_i  (b_in),
      .out_valid_o(s_axi.b_valid),
      .out_ready_i(s_axi.b_ready),
      .out_data_o ({s_axi.b_id, s_axi.b_resp})
  );

  dnb_skid_buffer #(
      .WIDTH(RBits)
  ) u_r_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_in_valid),
      .in_ready_o (r_in_ready),
      .in_data_i  (r_in),
      .out_valid_o(s_axi.r_valid),
      .out_ready_i(s_axi.r_ready),
      .out_data_o ({s_axi.r_id, s_axi.r_resp, s_axi.r_last, s_axi.r_data})
  );

  logic unused;
  assign unused = ^{hs.rsvd, hs.last, hs.tag, trk.wr_count, trk.rd_count};

endmodule
