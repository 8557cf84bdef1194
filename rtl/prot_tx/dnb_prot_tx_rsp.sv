// dnb_prot_tx_rsp: response class of the protocol TX bridge (AXI clock domain).
//
// Function: the local SoC's B and R responses on the manager port become B items (tag and
//   BRESP, b_item_*) and R messages (an R header and up to 8 beats of one ID and response,
//   ending at RLAST; dnb_prot_tx_group forms the groups). An R message's first item is its
//   first beat led by the R header (lead count 1), then one beat item per beat. B and R have
//   separate outputs towards the link clock (B items cost no credit there and pass R items),
//   so a B never waits behind R data; the R sender gives one item per cycle.
// Link loss: per tag the bridge counts the manager-port requests whose responses are owed
//   (AW or AR accepted by the RX bridge, minus B or R-with-last sent); while link_up_i is low
//   these counts are copied into per-tag stale counts. A message is dropped as it is sent
//   (its header decides for the whole message) while link_up_i is low or while its tag has a
//   stale request left, which it then retires: because responses of one tag keep their order,
//   the first responses of a tag after a link loss are exactly its stale ones. So BREADY and
//   RREADY stay high, the manager port's bursts complete, and no response to a request from
//   before the link loss reaches the partner, even after the link is back.
// Latency: B to B item 1 cycle; the first R beat of a group to its item (with the header) 2
//   cycles.
// Handshakes: valid/ready everywhere; item_* hold until item_ready_i.
module dnb_prot_tx_rsp #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (AXI clock domain)
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Link state in aclk, the one the RX bridge's request handler takes requests by
    input  logic                                               link_up_i,
    // Manager-port AW and AR accepted by the RX bridge, with their tags
    input  logic                                               mgr_aw_i,
    input  logic              [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_aw_tag_i,
    input  logic                                               mgr_ar_i,
    input  logic              [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_ar_tag_i,
    // AXI4 manager port, responses
           dnb_axi_if.mgr_rsp                                  m_axi,
    // B items towards the link clock side (tag and BRESP)
    output logic                                               b_item_valid_o,
    input  logic                                               b_item_ready_i,
    output logic              [dnb_cfg_pkg::tag_bits(CFG)-1:0] b_item_tag_o,
    output logic              [                           1:0] b_item_resp_o,
    // Response class R items towards the link clock side
    output logic                                               item_valid_o,
    input  logic                                               item_ready_i,
    output logic                                               item_hdr_o,
    output logic              [         CFG.AXI_DATA_BITS-1:0] item_data_o,
    output logic              [  dnb_pkg::LEAD_COUNT_BITS-1:0] item_lead_count_o,
    output logic              [    dnb_cfg_pkg::SLOT_BITS-1:0] item_lead_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned LW = LEAD_COUNT_BITS;
  localparam int unsigned CntBits = $clog2(MAX_GROUP_BEATS + 1);
  localparam int unsigned RDepth = 16;  // R beats waiting: two full groups

  // A response's key: the manager port's ID is the tag the partner sent.
  typedef struct packed {
    logic [TW-1:0] tag;
    logic [1:0]    resp;
  } rsp_key_t;

  typedef struct packed {
    rsp_key_t      key;
    logic          last;
    logic [DW-1:0] data;
  } r_beat_t;

  // A group's descriptor (dnb_prot_tx_group's layout): key, beats, RLAST on the last beat,
  // one unused user bit per beat and one unused end bit.
  typedef struct packed {
    rsp_key_t                   key;
    logic [CntBits-1:0]         beats;
    logic                       last;
    logic [MAX_GROUP_BEATS-1:0] user;
    logic                       end_info;
  } r_desc_t;

  localparam int unsigned KeyBits = $bits(rsp_key_t);

  // B input register ----------------------------------------------------------------------------
  logic     b_valid;
  logic     b_take;
  rsp_key_t b_in;
  rsp_key_t b_q;

  assign b_in.tag  = TW'(m_axi.b_id);
  assign b_in.resp = m_axi.b_resp;

  dnb_skid_buffer #(
      .WIDTH(KeyBits)
  ) u_b_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi.b_valid),
      .in_ready_o (m_axi.b_ready),
      .in_data_i  (b_in),
      .out_valid_o(b_valid),
      .out_ready_i(b_take),
      .out_data_o (b_q)
  );

  // R input register and grouping ---------------------------------------------------------------
  logic             r_valid;
  logic             r_ready;
  r_beat_t          r_in;
  r_beat_t          r_q;
  logic             desc_valid;
  logic             desc_take;
  r_desc_t          desc;
  logic             rd_valid;
  logic             rd_take;
  logic    [DW-1:0] rd_data;
  logic             demand;

  assign r_in.key.tag  = TW'(m_axi.r_id);
  assign r_in.key.resp = m_axi.r_resp;
  assign r_in.last     = m_axi.r_last;
  assign r_in.data     = m_axi.r_data;

  // R input register: one entry. RREADY is "empty, or the group takes the beat": the group's
  // ready is from its registers only (its data FIFO's full flag and its descriptor count),
  // so RREADY depends on registers alone and no skid entry is needed to cut the path.
  localparam int unsigned RBeatBits = $bits(r_beat_t);

  logic [RBeatBits-1:0] r_data_q;

  assign r_q = r_beat_t'(r_data_q);

  dnb_reg_slice #(
      .WIDTH(RBeatBits)
  ) u_r_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi.r_valid),
      .in_ready_o (m_axi.r_ready),
      .in_data_i  (RBeatBits'(r_in)),
      .out_valid_o(r_valid),
      .out_ready_i(r_ready),
      .out_data_o (r_data_q)
  );

  dnb_prot_tx_group #(
      .DATA_BITS(DW),
      .KEY_BITS (KeyBits),
      .USER_BITS(1),
      .END_BITS (1),
      .DEPTH    (RDepth)
  ) u_group (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (r_valid),
      .in_ready_o  (r_ready),
      .in_key_i    (r_q.key),
      .in_last_i   (r_q.last),
      .in_user_i   (1'b0),
      .in_end_i    (1'b0),
      .in_data_i   (r_q.data),
      .demand_i    (demand),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_take),
      .desc_o      (desc),
      .data_valid_o(rd_valid),
      .data_ready_i(rd_take),
      .data_o      (rd_data)
  );

  logic [     TW-1:0] d_tag;
  logic [CntBits-1:0] d_beats;

  assign d_tag   = desc.key.tag;
  assign d_beats = desc.beats;

  // Owed and stale responses per tag -------------------------------------------------------------
  // Hazard: the stale window is the link-down time of the RX bridge's request handler, which
  // takes requests only while its synchronized link_up is high, and not the local drain's
  // time (live low). The local drain may still run after the link is back (writes owing W
  // beats, SLVERR beats under RREADY backpressure) while the partner, its own drain done,
  // already sends new requests on tags it has freed. Those requests, accepted by the RX bridge
  // and counted here, are not stale: were they copied into the stale counts, or their
  // responses dropped because live was low, the partner's read would never get its beats and
  // the next response of the same tag would complete it with another read's data.
  localparam int unsigned N = CFG.OUTSTANDING;
  localparam int unsigned NTG = tag_count(CFG);  // tags the partner's tracker uses
  // Up to OUTSTANDING stale requests of a tag and as many new ones after the link is back.
  localparam int unsigned OwBits = $clog2(2 * N + 1);

  logic [NTG-1:0][OwBits-1:0] wr_owed_q;
  logic [NTG-1:0][OwBits-1:0] wr_stale_q;
  logic [NTG-1:0][OwBits-1:0] rd_owed_q;
  logic [NTG-1:0][OwBits-1:0] rd_stale_q;
  logic [NTG-1:0][OwBits-1:0] wr_owed_next;
  logic [NTG-1:0][OwBits-1:0] rd_owed_next;
  logic                       b_stale;  // the B offered answers a stale request
  logic                       r_stale;  // the R message offered belongs to a stale read
  logic                       b_done;  // a B leaves the sender
  logic                       r_done;  // an R message with the read's last beat leaves
  logic                       b_drop;
  logic                       r_drop;
  logic                       b_dead;  // the B leaving is dropped
  logic                       msg_drop;  // the R message leaving the sender is dropped

  assign b_stale = (wr_stale_q[b_q.tag] != '0);
  assign r_stale = (rd_stale_q[d_tag] != '0);

  for (genvar t = 0; t < NTG; t++) begin : g_owed
    assign wr_owed_next[t] = wr_owed_q[t] + OwBits'(mgr_aw_i && (mgr_aw_tag_i == TW'(t)))
                             - OwBits'(b_done && (b_q.tag == TW'(t)));
    assign rd_owed_next[t] = rd_owed_q[t] + OwBits'(mgr_ar_i && (mgr_ar_tag_i == TW'(t)))
                             - OwBits'(r_done && (d_tag == TW'(t)));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wr_owed_q[t]  <= '0;
        wr_stale_q[t] <= '0;
        rd_owed_q[t]  <= '0;
        rd_stale_q[t] <= '0;
      end else begin
        wr_owed_q[t] <= wr_owed_next[t];
        rd_owed_q[t] <= rd_owed_next[t];
        if (!link_up_i) begin
          wr_stale_q[t] <= wr_owed_next[t];
          rd_stale_q[t] <= rd_owed_next[t];
        end else begin
          if (b_done && b_dead && (b_q.tag == TW'(t)) && (wr_stale_q[t] != '0)) begin
            wr_stale_q[t] <= wr_stale_q[t] - OwBits'(1);
          end
          if (r_done && msg_drop && (d_tag == TW'(t)) && (rd_stale_q[t] != '0)) begin
            rd_stale_q[t] <= rd_stale_q[t] - OwBits'(1);
          end
        end
      end
    end
  end

  // B sender ------------------------------------------------------------------------------
  // A B offered and not taken is offered again, unchanged, in the next cycle (b_hold_q),
  // however the link state changes; a fresh B is dropped while the link is down or its tag
  // has a stale request left.
  logic b_hold_q;

  assign b_drop = !link_up_i || b_stale;
  assign b_dead = !b_hold_q && b_drop;
  assign b_take = b_valid && (b_dead || b_item_ready_i);
  assign b_done = b_take;
  assign b_item_valid_o = b_valid && !b_dead;
  assign b_item_tag_o = b_q.tag;
  assign b_item_resp_o = b_q.resp;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_hold_q <= 1'b0;
    end else begin
      b_hold_q <= b_item_valid_o && !b_item_ready_i;
    end
  end

  // R message sender -------------------------------------------------------------------------
  logic                 busy_q;  // sending the beats of an R message after its first
  logic [  CntBits-1:0] rem_q;  // beats of it still to send
  logic                 dead_q;  // the message in progress is dropped
  logic                 sel_r;
  logic                 sel_beat;
  logic                 sel_dead;
  logic                 out_in_valid;
  logic                 out_in_ready;
  logic                 taken;
  logic [SLOT_BITS-1:0] r_slot;

  // An item offered to the output and not taken is offered again, unchanged, in the next
  // cycle (hold_q), whatever arrives meanwhile or however the link state changes.
  logic                 hold_q;

  // The R header waits for its first beat (a descriptor is pushed only once its beats are in
  // the data FIFO, so the beat follows within a cycle) and both leave as one item. A held
  // message start stays selected: its descriptor and beat wait until taken.
  assign sel_beat = busy_q && rd_valid;
  assign sel_r = !busy_q && desc_valid && rd_valid;
  assign r_drop = !link_up_i || r_stale;
  assign sel_dead = busy_q ? dead_q : (!hold_q && r_drop);
  assign msg_drop = sel_dead;
  assign r_done = desc_take && desc.last;
  assign taken = (sel_beat || sel_r) && (sel_dead || out_in_ready);
  assign out_in_valid = (sel_beat || sel_r) && !sel_dead;
  assign desc_take = sel_r && taken;
  assign rd_take = (sel_beat || sel_r) && taken;
  assign demand = !busy_q;

  always_comb begin
    slot_r_t s;
    s       = '0;
    s.msg   = MSG_R;
    s.tag   = 8'(d_tag);
    s.resp  = desc.key.resp;
    s.last  = desc.last;
    s.beats = 4'(d_beats);
    r_slot  = s;
  end

  // Every R item is a beat item; a message start is its first beat led by the R header.
  assign item_hdr_o        = 1'b0;
  assign item_data_o       = rd_data;
  assign item_lead_count_o = LW'(sel_r);
  // Zero lead slot on other items, so that a held item's whole payload is stable.
  assign item_lead_o       = sel_r ? r_slot : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= out_in_valid && !out_in_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      rem_q  <= '0;
      dead_q <= 1'b0;
    end else begin
      if (desc_take) begin
        busy_q <= (d_beats != CntBits'(1));
        rem_q  <= d_beats - CntBits'(1);
        dead_q <= sel_dead;
      end else if (rd_take) begin
        busy_q <= (rem_q != CntBits'(1));
        rem_q  <= rem_q - CntBits'(1);
      end
    end
  end

  // The asynchronous FIFOs towards the link clock take the items directly: their ready is a
  // registered flag and their storage is the register, so no output register is needed here.
  assign item_valid_o = out_in_valid;
  assign out_in_ready = item_ready_i;

  logic unused;
  assign unused = ^{desc.user, desc.end_info};

endmodule
