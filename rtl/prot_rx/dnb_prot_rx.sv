// dnb_prot_rx: protocol RX bridge. Received slots of the three FDI classes become the
// partner's requests on the local AXI4 manager port (REQ), responses on the local AXI4
// subordinate port (RSP) and AXI4-Stream output beats (STREAM); freed slots are counted back.
//
// Structure: per class a dnb_prot_rx_pool in lclk (receive buffer of CREDIT_SLOTS slots that
//   rebuilds items: a header alone, or a beat with the header slots that lead it; cred_released)
//   and a dnb_async_fifo of 16 items to aclk (REQ: 1 + WS slots of lead, RSP and STREAM: one);
//   in front of the RSP pool dnb_prot_rx_bsplit takes the B headers out into a B queue with a
//   dnb_async_fifo of its own. Then dnb_prot_rx_req, dnb_prot_rx_rsp (tracker completion,
//   link-loss drain) and dnb_prot_rx_stream in aclk. fdi.link_up crosses to aclk through
//   dnb_tech_sync; live_o/hold_o tell the TX bridge whether requests go to the link; w_open_i:
//   writes held by the tracker still owe W beats.
// Latency: rx_slot to AXI valid 7 to 8 link cycles (pool bank write and read, the
//   asynchronous FIFO's 4, the output register), one more for R and B (the B split stage).
// Throughput: one item per class per cycle, and one B; a header and its beat are one item.
// Handshakes: no backpressure on fdi.rx_*: credits bound each pool; valid/ready on AXI.
//   Outstanding counts and error events reach lclk through dnb_handshake_sync and
//   dnb_pulse_sync (err_o: one-cycle pulses, bit = dnb_pkg::err_code_e; events merge).
// Clocks: clk_a_i/rst_a_ni (aclk), clk_l_i/rst_l_ni (lclk), resets already synchronized to
//   their clocks and asserted together.
module dnb_prot_rx #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // AXI clock and reset
    input  logic                                                 clk_a_i,
    input  logic                                                 rst_a_ni,
    // Link clock and reset
    input  logic                                                 clk_l_i,
    input  logic                                                 rst_l_ni,
    // AXI4 subordinate port: responses to the local SoC's requests
           dnb_axi_if.sub_rsp                                    s_axi,
    // AXI4 manager port: the partner's requests replayed on the local SoC
           dnb_axi_if.mgr_req                                    m_axi,
    // AXI4-Stream output
           dnb_axis_if.src                                       m_axis,
    // FDI receive side, credit release and link state
           dnb_fdi_if.rx_bridge                                  fdi,
    // Tracker completion and link-loss drain
           dnb_trk_if.rx_bridge                                  trk,
    // From the TX bridge (aclk): writes held by the tracker still owe W beats
    input  logic                                                 w_open_i,
    // To the TX bridge (aclk): requests go to the link; hold new requests
    output logic                                                 live_o,
    output logic                                                 hold_o,
    // To the TX bridge (aclk): manager-port AW and AR accepted, with their tags
    output logic                                                 mgr_aw_o,
    output logic                [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_aw_tag_o,
    output logic                                                 mgr_ar_o,
    output logic                [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_ar_tag_o,
    // Outstanding writes and reads of the subordinate port (lclk, for the register file)
    output logic                [                           7:0] wr_outstanding_o,
    output logic                [                           7:0] rd_outstanding_o,
    // Error events (lclk, one-cycle pulses, bit = dnb_pkg::err_code_e)
    output logic                [          dnb_pkg::NUM_ERR-1:0] err_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned NCL = NUM_CLASSES;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned SB = SLOT_BITS;
  localparam int unsigned MaxLead = 1 + strb_slots(CFG);  // request class lead slots
  localparam int unsigned LW = LEAD_COUNT_BITS;
  localparam int unsigned FifoDepth = 16;  // covers the two-way synchronizer delay at 1/cycle
  localparam int unsigned SyncStages = 2;
  localparam int unsigned CountBits = 16;  // outstanding writes and reads
  localparam int unsigned FS = flit_slots(CFG);
  localparam int unsigned CNTW = $clog2(FS + 1);
  localparam int unsigned TW = tag_bits(CFG);

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  if (MaxLead > MAX_LEAD_SLOTS) begin : g_chk_lead
    $error("dnb_prot_rx: a beat's lead is one header and its WS slots, at most MAX_LEAD_SLOTS");
  end

  // Link state to aclk ------------------------------------------------------------------------
  logic link_up_a;

  dnb_tech_sync #(
      .STAGES     (SyncStages),
      .RESET_VALUE(1'b0)
  ) u_link_sync (
      .clk_i (clk_a_i),
      .rst_ni(rst_a_ni),
      .d_i   (fdi.link_up),
      .q_o   (link_up_a)
  );

  // Receive pools (lclk) and the crossings to aclk ----------------------------------------------
  // Items carry their lead slots: up to 1 + WS slots per beat in the request class, one header
  // in the others; each class's FIFO is as wide as its own items.
  logic [NCL-1:0]                      pool_valid;
  logic [NCL-1:0]                      pool_ready;
  logic [NCL-1:0]                      item_valid;
  logic [NCL-1:0]                      item_ready;
  logic [NCL-1:0]                      item_hdr;
  logic [NCL-1:0][     LW-1:0]         item_lead_count;
  logic [NCL-1:0][MaxLead-1:0][SB-1:0] item_lead;
  logic [NCL-1:0][     DW-1:0]         item_data;
  // B responses: out of the RSP slots in lclk, crossed to aclk on their own
  logic                                b_l_valid;
  logic                                b_l_ready;
  logic [ TW-1:0]                      b_l_tag;
  logic [    1:0]                      b_l_resp;
  logic                                b_a_valid;
  logic                                b_a_ready;
  logic [ TW-1:0]                      b_a_tag;
  logic [    1:0]                      b_a_resp;

  for (genvar c = 0; c < NCL; c++) begin : g_class
    localparam int unsigned WsSlots = (c == int'(CL_REQ)) ? strb_slots(CFG) : 0;
    localparam int unsigned Lead = 1 + WsSlots;
    localparam int unsigned Lw = $clog2(Lead + 1);
    localparam int unsigned ItemBits = 1 + Lw + Lead * SB + DW;

    logic                    p_hdr;
    logic [  Lw-1:0]         p_lead_count;
    logic [Lead-1:0][SB-1:0] p_lead;
    logic [  DW-1:0]         p_data;
    logic [  Lw-1:0]         i_lead_count;
    logic [Lead-1:0][SB-1:0] i_lead;
    logic [CNTW-1:0]         s_count;
    logic [  FS-1:0]         s_hdr;
    logic [  FS-1:0][SB-1:0] s_slot;

    // The RSP pool takes the received slots without their B headers.
    if (c == int'(CL_RSP)) begin : g_bsplit
      dnb_prot_rx_bsplit #(
          .CFG(CFG)
      ) u_bsplit (
          .clk_i      (clk_l_i),
          .rst_ni     (rst_l_ni),
          .link_up_i  (fdi.link_up),
          .rx_count_i (fdi.rx_count[c]),
          .rx_hdr_i   (fdi.rx_hdr[c]),
          .rx_slot_i  (fdi.rx_slot[c]),
          .out_count_o(s_count),
          .out_hdr_o  (s_hdr),
          .out_slot_o (s_slot),
          .b_valid_o  (b_l_valid),
          .b_ready_i  (b_l_ready),
          .b_tag_o    (b_l_tag),
          .b_resp_o   (b_l_resp)
      );
    end else begin : g_direct
      assign s_count = fdi.rx_count[c];
      assign s_hdr   = fdi.rx_hdr[c];
      assign s_slot  = fdi.rx_slot[c];
    end

    dnb_prot_rx_pool #(
        .CFG     (CFG),
        .WS_SLOTS(WsSlots)
    ) u_pool (
        .clk_i           (clk_l_i),
        .rst_ni          (rst_l_ni),
        .link_up_i       (fdi.link_up),
        .rx_count_i      (s_count),
        .rx_hdr_i        (s_hdr),
        .rx_slot_i       (s_slot),
        .out_valid_o     (pool_valid[c]),
        .out_ready_i     (pool_ready[c]),
        .out_hdr_o       (p_hdr),
        .out_lead_count_o(p_lead_count),
        .out_lead_o      (p_lead),
        .out_data_o      (p_data),
        .cred_released_o (fdi.cred_released[c])
    );

    dnb_async_fifo #(
        .WIDTH      (ItemBits),
        .DEPTH      (FifoDepth),
        .SYNC_STAGES(SyncStages)
    ) u_fifo (
        .wr_clk_i  (clk_l_i),
        .wr_rst_ni (rst_l_ni),
        .wr_valid_i(pool_valid[c]),
        .wr_ready_o(pool_ready[c]),
        .wr_data_i ({p_hdr, p_lead_count, p_lead, p_data}),
        .rd_clk_i  (clk_a_i),
        .rd_rst_ni (rst_a_ni),
        .rd_valid_o(item_valid[c]),
        .rd_ready_i(item_ready[c]),
        .rd_data_o ({item_hdr[c], i_lead_count, i_lead, item_data[c]})
    );

    assign item_lead_count[c] = LW'(i_lead_count);
    assign item_lead[c]       = (MaxLead * SB)'(i_lead);
  end

  dnb_async_fifo #(
      .WIDTH      (TW + 2),
      .DEPTH      (FifoDepth),
      .SYNC_STAGES(SyncStages)
  ) u_b_fifo (
      .wr_clk_i  (clk_l_i),
      .wr_rst_ni (rst_l_ni),
      .wr_valid_i(b_l_valid),
      .wr_ready_o(b_l_ready),
      .wr_data_i ({b_l_tag, b_l_resp}),
      .rd_clk_i  (clk_a_i),
      .rd_rst_ni (rst_a_ni),
      .rd_valid_o(b_a_valid),
      .rd_ready_i(b_a_ready),
      .rd_data_o ({b_a_tag, b_a_resp})
  );

  // Class handlers (aclk) ----------------------------------------------------------------------
  logic err_proto_req;
  logic err_proto_rsp;
  logic err_proto_str;
  logic err_linkloss;
  logic err_stream_cut;

  dnb_prot_rx_req #(
      .CFG(CFG)
  ) u_req (
      .clk_i            (clk_a_i),
      .rst_ni           (rst_a_ni),
      .link_up_i        (link_up_a),
      .item_valid_i     (item_valid[CL_REQ]),
      .item_ready_o     (item_ready[CL_REQ]),
      .item_hdr_i       (item_hdr[CL_REQ]),
      .item_lead_count_i(item_lead_count[CL_REQ]),
      .item_lead_i      (item_lead[CL_REQ]),
      .item_data_i      (item_data[CL_REQ]),
      .m_axi            (m_axi),
      .mgr_aw_o         (mgr_aw_o),
      .mgr_aw_tag_o     (mgr_aw_tag_o),
      .mgr_ar_o         (mgr_ar_o),
      .mgr_ar_tag_o     (mgr_ar_tag_o),
      .err_proto_o      (err_proto_req)
  );

  dnb_prot_rx_rsp #(
      .CFG(CFG)
  ) u_rsp (
      .clk_i           (clk_a_i),
      .rst_ni          (rst_a_ni),
      .link_up_i       (link_up_a),
      .w_open_i        (w_open_i),
      .live_o          (live_o),
      .hold_o          (hold_o),
      .item_valid_i    (item_valid[CL_RSP]),
      .item_ready_o    (item_ready[CL_RSP]),
      .item_hdr_i      (item_hdr[CL_RSP]),
      .item_lead_i     (item_lead_count[CL_RSP][0]),
      .item_lead_slot_i(item_lead[CL_RSP][0]),
      .item_data_i     (item_data[CL_RSP]),
      .b_valid_i       (b_a_valid),
      .b_ready_o       (b_a_ready),
      .b_tag_i         (b_a_tag),
      .b_resp_i        (b_a_resp),
      .s_axi           (s_axi),
      .trk             (trk),
      .err_linkloss_o  (err_linkloss),
      .err_proto_o     (err_proto_rsp)
  );

  dnb_prot_rx_stream #(
      .CFG(CFG)
  ) u_stream (
      .clk_i           (clk_a_i),
      .rst_ni          (rst_a_ni),
      .link_up_i       (link_up_a),
      .item_valid_i    (item_valid[CL_STR]),
      .item_ready_o    (item_ready[CL_STR]),
      .item_hdr_i      (item_hdr[CL_STR]),
      .item_lead_i     (item_lead_count[CL_STR][0]),
      .item_lead_slot_i(item_lead[CL_STR][0]),
      .item_data_i     (item_data[CL_STR]),
      .m_axis          (m_axis),
      .err_proto_o     (err_proto_str),
      .err_cut_o       (err_stream_cut)
  );

  // Outstanding counts to lclk: resampled whenever the previous value has crossed ---------------
  logic                 cnt_src_ready;
  logic [CountBits-1:0] cnt_src_q;  // held stable while it crosses
  logic                 cnt_dst_valid;
  logic [CountBits-1:0] cnt_dst;
  logic [CountBits-1:0] cnt_q;

  always_ff @(posedge clk_a_i) begin
    if (!rst_a_ni) begin
      cnt_src_q <= '0;
    end else if (cnt_src_ready) begin
      cnt_src_q <= {trk.wr_count, trk.rd_count};
    end
  end

  dnb_handshake_sync #(
      .WIDTH(CountBits)
  ) u_cnt_sync (
      .src_clk_i  (clk_a_i),
      .src_rst_ni (rst_a_ni),
      .src_valid_i(1'b1),
      .src_ready_o(cnt_src_ready),
      .src_data_i (cnt_src_q),
      .dst_clk_i  (clk_l_i),
      .dst_rst_ni (rst_l_ni),
      .dst_valid_o(cnt_dst_valid),
      .dst_ready_i(1'b1),
      .dst_data_o (cnt_dst)
  );

  always_ff @(posedge clk_l_i) begin
    if (!rst_l_ni) begin
      cnt_q <= '0;
    end else if (cnt_dst_valid) begin
      cnt_q <= cnt_dst;
    end
  end

  assign wr_outstanding_o = cnt_q[CountBits-1:8];
  assign rd_outstanding_o = cnt_q[7:0];

  // Error events to lclk -----------------------------------------------------------------------
  logic proto_busy;
  logic loss_busy;
  logic err_proto_l;
  logic err_loss_l;

  dnb_pulse_sync u_proto_sync (
      .src_clk_i  (clk_a_i),
      .src_rst_ni (rst_a_ni),
      .src_pulse_i((err_proto_req || err_proto_rsp || err_proto_str) && !proto_busy),
      .src_busy_o (proto_busy),
      .dst_clk_i  (clk_l_i),
      .dst_rst_ni (rst_l_ni),
      .dst_pulse_o(err_proto_l)
  );

  dnb_pulse_sync u_loss_sync (
      .src_clk_i  (clk_a_i),
      .src_rst_ni (rst_a_ni),
      .src_pulse_i((err_linkloss || err_stream_cut) && !loss_busy),
      .src_busy_o (loss_busy),
      .dst_clk_i  (clk_l_i),
      .dst_rst_ni (rst_l_ni),
      .dst_pulse_o(err_loss_l)
  );

  always_comb begin
    err_o                   = '0;
    err_o[ERR_PROTO]        = err_proto_l;
    err_o[ERR_AXI_LINKLOSS] = err_loss_l;
  end

endmodule
