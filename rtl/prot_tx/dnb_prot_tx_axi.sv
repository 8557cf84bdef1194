// dnb_prot_tx_axi: request class of the protocol TX bridge (AXI clock domain).
//
// Function: AW and AR enter through skid buffers, take a tag from the tracker and become AW
//   and AR header slots in two small header FIFOs; each allocated AW also queues what its
//   burst's implied strobes need. W beats enter the write-data buffer (dnb_prot_ram_fifo,
//   OUTSTANDING beats), then a W stage register that compares each WSTRB with the strobe its
//   burst implies (dnb_prot_strb_gen). A W beat is one beat item: its WS slots (part 0 first)
//   lead it when its strobe is not the implied one, and the first beat of a burst whose AW is
//   still waiting carries that AW as its first lead slot. An AW goes as a header item of its
//   own only while no W beat waits in the stage; AR headers are always header items. One item
//   per cycle goes into the asynchronous FIFO towards the link clock side.
// Ordering: W beats are in AW order; a beat leaves only behind its burst's AW (sent before, or
//   leading the beat). AR takes turns with the other items when both wait.
// Link loss: while live_i is low, AW and AR are still allocated (the RX bridge answers them
//   from the tracker) and their headers are dropped; a header allocated or waiting while
//   live_i was low stays dead when live_i rises (recorded per header FIFO entry). Every W burst
//   open when live_i fell and every burst whose AW was dropped is dropped beat by beat, so
//   WREADY stays high. hold_i (link back, drain not finished) stops new AW and AR until the
//   drain is done.
// Latency: AW to header item 3 cycles (skid, tracker request, header FIFO); W beat to its item
//   2 cycles into an empty buffer (holding register, W stage). Handshakes: valid/ready
//   everywhere; item_* hold until item_ready_i.
module dnb_prot_tx_axi #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (AXI clock domain)
    input logic clk_i,
    input logic rst_ni,
    // Link state from the RX bridge: requests go to the link; hold new requests
    input logic live_i,
    input logic hold_i,
    // AXI4 subordinate port, requests
    dnb_axi_if.sub_req s_axi,
    // Tracker allocation
    dnb_trk_if.tx_bridge trk,
    // A write held by the tracker still owes W beats on the port
    output logic w_open_o,
    // Request class items towards the link clock side: header or beat, lead slots of a beat
    output logic item_valid_o,
    input logic item_ready_i,
    output logic item_hdr_o,
    output logic [CFG.AXI_DATA_BITS-1:0] item_data_o,
    output logic [dnb_pkg::LEAD_COUNT_BITS-1:0] item_lead_count_o,
    output logic [dnb_pkg::MAX_LEAD_SLOTS-1:0][dnb_cfg_pkg::SLOT_BITS-1:0] item_lead_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned SW = DW / 8;
  localparam int unsigned IDW = CFG.AXI_ID_BITS;
  localparam int unsigned ADW = CFG.AXI_ADDR_BITS;
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned NPARTS = strb_slots(CFG);
  localparam int unsigned WS_STRB = 120;
  localparam int unsigned ML = MAX_LEAD_SLOTS;
  localparam int unsigned LW = LEAD_COUNT_BITS;
  localparam int unsigned AL = $clog2(SW);
  localparam int unsigned WBits = DW + SW + 1;  // data, strobes, last
  localparam int unsigned BurstBits = 10;  // open W bursts, two OUTSTANDING windows at most
  localparam int unsigned OwedBits = 10;  // signed: AW accepted minus WLAST accepted

  if (NPARTS > 2) begin : g_chk_parts
    $error("dnb_prot_tx_axi: more than two WS parts per beat");
  end
  if (NPARTS + 1 > ML) begin : g_chk_lead
    $error("dnb_prot_tx_axi: an AW and the WS slots exceed MAX_LEAD_SLOTS");
  end
  if (ADW > 48) begin : g_chk_addr
    $error("dnb_prot_tx_axi: AXI_ADDR_BITS above the 48-bit AW field");
  end
  if (TW > 8) begin : g_chk_tag
    $error("dnb_prot_tx_axi: TAG_BITS above the 8-bit tag field of the AW and AR headers");
  end
  if (AL > STRB_ADDR_BITS) begin : g_chk_strb_addr
    $error("dnb_prot_tx_axi: data width above the strobe information's address bits");
  end

  // AW and AR input registers -------------------------------------------------------------------
  // One AW or AR request as registered at the port: its ID and the fields carried unchanged.
  typedef struct packed {
    logic [IDW-1:0] id;
    ax_fields_t     f;
  } ax_req_t;

  localparam int unsigned AxBits = $bits(ax_req_t);

  ax_req_t aw_in;
  ax_req_t aw_q;
  logic    aw_q_valid;
  logic    aw_q_ready;
  ax_req_t ar_in;
  ax_req_t ar_q;
  logic    ar_q_valid;
  logic    ar_q_ready;

  always_comb begin
    aw_in.id       = s_axi.aw_id;
    aw_in.f.addr   = 48'(s_axi.aw_addr);
    aw_in.f.len    = s_axi.aw_len;
    aw_in.f.size   = s_axi.aw_size;
    aw_in.f.burst  = s_axi.aw_burst;
    aw_in.f.lock   = s_axi.aw_lock;
    aw_in.f.cache  = s_axi.aw_cache;
    aw_in.f.prot   = s_axi.aw_prot;
    aw_in.f.qos    = s_axi.aw_qos;
    aw_in.f.region = s_axi.aw_region;
    ar_in.id       = s_axi.ar_id;
    ar_in.f.addr   = 48'(s_axi.ar_addr);
    ar_in.f.len    = s_axi.ar_len;
    ar_in.f.size   = s_axi.ar_size;
    ar_in.f.burst  = s_axi.ar_burst;
    ar_in.f.lock   = s_axi.ar_lock;
    ar_in.f.cache  = s_axi.ar_cache;
    ar_in.f.prot   = s_axi.ar_prot;
    ar_in.f.qos    = s_axi.ar_qos;
    ar_in.f.region = s_axi.ar_region;
  end

  dnb_skid_buffer #(
      .WIDTH(AxBits)
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axi.aw_valid),
      .in_ready_o (s_axi.aw_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_q_valid),
      .out_ready_i(aw_q_ready),
      .out_data_o (aw_q)
  );

  dnb_skid_buffer #(
      .WIDTH(AxBits)
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axi.ar_valid),
      .in_ready_o (s_axi.ar_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_q_valid),
      .out_ready_i(ar_q_ready),
      .out_data_o (ar_q)
  );

  // Header slot of an AW or AR from the registered request (its ID replaced by the tag).
  function automatic logic [SLOT_BITS-1:0] ax_slot(logic [3:0] msg, ax_fields_t ax,
                                                   logic [TW-1:0] tag);
    slot_ax_t s;
    s        = '0;
    s.msg    = msg;
    s.tag    = 8'(tag);
    s.region = ax.region;
    s.qos    = ax.qos;
    s.prot   = ax.prot;
    s.cache  = ax.cache;
    s.lock   = ax.lock;
    s.burst  = ax.burst;
    s.size   = ax.size;
    s.len    = ax.len;
    s.addr   = ax.addr;
    return s;
  endfunction


  // Tracker allocation -----------------------------------------------------------------------
  logic                       awh_in_ready;
  logic                       arh_in_ready;
  logic                       aw_alloc;
  logic                       ar_alloc;
  logic       [SLOT_BITS-1:0] awh_in;
  logic       [SLOT_BITS-1:0] arh_in;

  logic       [          1:0] awh_count;
  logic       [          1:0] arh_count;
  logic                       aw_req;  // the AW goes into the tracker's request register
  logic                       ar_req;
  logic                       aw_room;
  logic                       ar_room;
  logic                       aw_pend_q;  // a request in the tracker, not yet allocated
  logic                       ar_pend_q;
  ax_fields_t                 aw_pend_f_q;  // its fields, for the header built at allocation
  ax_fields_t                 ar_pend_f_q;
  ax_fields_t                 ar_out_f;  // the fields the AR header carries
  logic                       info_room;

  // The tracker allocates a registered request a cycle or more after taking it: a request
  // goes to it only when its header FIFO has room for it and for the one still pending, and
  // an AW also only when the strobe information FIFO has room for both.
  assign aw_room = ((awh_count == 2'd0) || ((awh_count == 2'd1) && !aw_pend_q)) && info_room;
  assign ar_room = (arh_count == 2'd0) || ((arh_count == 2'd1) && !ar_pend_q);
  assign trk.wr_alloc_valid = aw_q_valid && aw_room && !hold_i;
  assign trk.wr_alloc_id = aw_q.id;
  assign trk.wr_alloc_lock = aw_q.f.lock;
  assign trk.rd_alloc_valid = ar_q_valid && ar_room && !hold_i;
  assign trk.rd_alloc_id = ar_q.id;
  assign trk.rd_alloc_lock = ar_q.f.lock;
  assign trk.rd_alloc_len = ar_q.f.len;
  assign aw_req = trk.wr_alloc_valid && trk.wr_alloc_ready;
  assign ar_req = trk.rd_alloc_valid && trk.rd_alloc_ready;
  assign aw_q_ready = aw_req;
  assign ar_q_ready = ar_req;
  assign aw_alloc = trk.wr_alloc_done;
  assign ar_alloc = trk.rd_alloc_done;
  assign awh_in = ax_slot(MSG_AW, aw_pend_f_q, trk.wr_alloc_tag);
  assign arh_in = ax_slot(MSG_AR, ar_out_f, trk.rd_alloc_tag);
  // An exclusive read the tracker sends as an ordinary one (exclusive fallback) loses ARLOCK.
  always_comb begin
    ar_out_f = ar_pend_f_q;
    ar_out_f.lock = ar_pend_f_q.lock && trk.rd_alloc_excl;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_pend_q <= 1'b0;
      ar_pend_q <= 1'b0;
    end else begin
      if (aw_req) begin
        aw_pend_q <= 1'b1;
      end else if (aw_alloc) begin
        aw_pend_q <= 1'b0;
      end
      if (ar_req) begin
        ar_pend_q <= 1'b1;
      end else if (ar_alloc) begin
        ar_pend_q <= 1'b0;
      end
    end
  end

  localparam int unsigned AxFieldBits = $bits(ax_fields_t);

  logic [AxFieldBits-1:0] aw_pend_f;
  logic [AxFieldBits-1:0] ar_pend_f;

  dnb_tech_reg_en #(
      .WIDTH(AxFieldBits)
  ) u_aw_pend (
      .clk_i(clk_i),
      .en_i (aw_req),
      .d_i  (AxFieldBits'(aw_q.f)),
      .q_o  (aw_pend_f)
  );

  dnb_tech_reg_en #(
      .WIDTH(AxFieldBits)
  ) u_ar_pend (
      .clk_i(clk_i),
      .en_i (ar_req),
      .d_i  (AxFieldBits'(ar_q.f)),
      .q_o  (ar_pend_f)
  );

  assign aw_pend_f_q = ax_fields_t'(aw_pend_f);
  assign ar_pend_f_q = ax_fields_t'(ar_pend_f);

  logic                 awh_valid;
  logic                 awh_take;
  logic [SLOT_BITS-1:0] awh_slot;
  logic                 arh_valid;
  logic                 arh_take;
  logic [SLOT_BITS-1:0] arh_slot;
  logic [          1:0] awh_dead_q;  // oldest header FIFO entries that are dead
  logic [          1:0] arh_dead_q;
  logic                 awh_dead;  // the head header is dropped when taken
  logic                 arh_dead;

  dnb_sync_fifo #(
      .WIDTH       (SLOT_BITS),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_awh_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_alloc),
      .in_ready_o (awh_in_ready),
      .in_data_i  (awh_in),
      .out_valid_o(awh_valid),
      .out_ready_i(awh_take),
      .out_data_o (awh_slot),
      .count_o    (awh_count)
  );

  dnb_sync_fifo #(
      .WIDTH       (SLOT_BITS),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_arh_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_alloc),
      .in_ready_o (arh_in_ready),
      .in_data_i  (arh_in),
      .out_valid_o(arh_valid),
      .out_ready_i(arh_take),
      .out_data_o (arh_slot),
      .count_o    (arh_count)
  );

  // Implied strobes of the W bursts in AW order: one entry per AW allocated (live or dead),
  // popped when the burst's last beat enters the W stage, so the head entry is always the
  // burst of the next beat to enter it. Open bursts are at most two OUTSTANDING windows (the
  // drain may answer writes whose beats still wait); allocation waits for room.
  localparam int unsigned InfoDepth = 2 * CFG.OUTSTANDING;
  localparam int unsigned InfoCountBits = $clog2(InfoDepth + 1);

  logic                         info_in_ready;
  logic                         info_valid;
  w_burst_t                     info;
  logic     [InfoCountBits-1:0] info_count;
  logic     [           SW-1:0] implied;
  logic                         wf_load;  // the head beat enters the W stage
  logic                         wb_last;

  w_burst_t                     info_in;

  // What the burst's implied strobes need, from the AW fields of the allocation.
  always_comb begin
    info_in.addr  = STRB_ADDR_BITS'(aw_pend_f_q.addr[AL-1:0]);
    info_in.size  = aw_pend_f_q.size;
    info_in.burst = aw_pend_f_q.burst;
    info_in.len   = aw_pend_f_q.len[3:0];
  end

  // Room for the pending allocation and this one: two below the depth.
  assign info_room = (info_count <= InfoCountBits'(InfoDepth - 2));

  dnb_sync_fifo #(
      .WIDTH       ($bits(w_burst_t)),
      .DEPTH       (InfoDepth),
      .FALL_THROUGH(1'b0)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_alloc),
      .in_ready_o (info_in_ready),
      .in_data_i  (info_in),
      .out_valid_o(info_valid),
      .out_ready_i(wf_load && wb_last),
      .out_data_o (info),
      .count_o    (info_count)
  );

  // Deadness is recorded with the header: a header allocated, or still waiting, while the link
  // is not live was answered by the RX bridge's drain, so it is dropped when taken even if the
  // link is live again by then (the drain may already have retired its tag). Dead headers are
  // always the oldest in their FIFO: every entry present while live_i is low is dead.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awh_dead_q <= '0;
      arh_dead_q <= '0;
    end else begin
      if (!live_i) begin
        awh_dead_q <= awh_count + 2'(aw_alloc) - 2'(awh_take);
      end else if (awh_take && (awh_dead_q != '0)) begin
        awh_dead_q <= awh_dead_q - 2'd1;
      end
      if (!live_i) begin
        arh_dead_q <= arh_count + 2'(ar_alloc) - 2'(arh_take);
      end else if (arh_take && (arh_dead_q != '0)) begin
        arh_dead_q <= arh_dead_q - 2'd1;
      end
    end
  end

  assign awh_dead = !live_i || (awh_dead_q != '0);
  assign arh_dead = !live_i || (arh_dead_q != '0);

  // Write-data buffer and W stage -------------------------------------------------------------
  // One W beat in the W stage: its data and strobes, whether it is its burst's first and last
  // beat, and whether its strobe differs from the implied one (its WS slots lead it).
  typedef struct packed {
    logic          first;
    logic          last;
    logic          partial;
    logic [SW-1:0] strb;
    logic [DW-1:0] data;
  } w_stage_t;

  logic                 wb_valid;
  logic     [WBits-1:0] wb_data;
  logic     [   DW-1:0] wb_wdata;
  logic     [   SW-1:0] wb_strb;
  logic                 w_first_q;  // the head beat is its burst's first
  logic                 wf_in_ready;
  logic                 wf_valid;
  logic                 w_take;
  w_stage_t             wf_in;
  w_stage_t             wf;

  dnb_prot_ram_fifo #(
      .WIDTH(WBits),
      .DEPTH(CFG.OUTSTANDING)
  ) u_wbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axi.w_valid),
      .in_ready_o (s_axi.w_ready),
      .in_data_i  ({s_axi.w_last, s_axi.w_strb, s_axi.w_data}),
      .out_valid_o(wb_valid),
      .out_ready_i(wf_load),
      .out_data_o (wb_data)
  );

  assign {wb_last, wb_strb, wb_wdata} = wb_data;

  // A beat enters the W stage once its burst's strobe information is known (its AW is
  // allocated); the strobe compare is the last logic before the stage register.
  assign wf_load = wb_valid && info_valid && wf_in_ready;

  dnb_prot_strb_gen #(
      .DATA_BITS(DW)
  ) u_strb_gen (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .addr_i (info.addr[AL-1:0]),
      .size_i (info.size),
      .burst_i(info.burst),
      .len_i  (info.len),
      .step_i (wf_load),
      .last_i (wb_last),
      .strb_o (implied)
  );

  always_comb begin
    wf_in.first   = w_first_q;
    wf_in.last    = wb_last;
    wf_in.partial = (wb_strb != implied);
    wf_in.strb    = wb_strb;
    wf_in.data    = wb_wdata;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_first_q <= 1'b1;
    end else if (wf_load) begin
      w_first_q <= wb_last;
    end
  end

  // The W stage is one register: it takes a beat when empty or when its beat leaves in the
  // same cycle, so one beat per cycle passes. Its ready (w_take) comes from the item
  // multiplexer's registered state and the crossing FIFO's registered ready, and reaches the
  // write-data buffer's read enable in the same cycle (no second entry is needed to cut it).
  localparam int unsigned WStageBits = $bits(w_stage_t);

  logic [WStageBits-1:0] wf_q;

  assign wf = w_stage_t'(wf_q);

  dnb_reg_slice #(
      .WIDTH(WStageBits)
  ) u_w_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wb_valid && info_valid),
      .in_ready_o (wf_in_ready),
      .in_data_i  (WStageBits'(wf_in)),
      .out_valid_o(wf_valid),
      .out_ready_i(w_take),
      .out_data_o (wf_q)
  );

  // WS slots of the staged beat, part 0 first.
  logic [          1:0][SLOT_BITS-1:0] ws_slot;
  logic [2*WS_STRB-1:0]                strb_ext;  // strobes zero-extended to two parts

  assign strb_ext = (2 * WS_STRB)'(wf.strb);

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      slot_ws_t s;
      s          = '0;
      s.msg      = MSG_WS;
      s.part     = 4'(p);
      s.strb     = strb_ext[WS_STRB*p+:WS_STRB];
      ws_slot[p] = s;
    end
  end

  // Request class multiplexer ------------------------------------------------------------------
  logic [BurstBits-1:0] bursts_q;  // AW headers out minus W bursts finished
  logic [BurstBits-1:0] dead_q;  // the oldest bursts_q that are dropped
  logic [BurstBits-1:0] bursts_next;
  logic                 prefer_ar_q;
  logic                 w_ok;
  logic                 aw_alone_ok;
  logic                 other_ok;
  logic                 fresh_ar;
  logic                 sel_w;
  logic                 sel_aw;
  logic                 sel_ar;
  logic                 sel_lead_aw;  // the W item carries its burst's AW
  logic                 w_dead;  // the W item's burst is dropped
  logic                 w_fin;
  logic                 sel_dead;
  logic                 out_in_valid;
  logic                 out_in_ready;
  logic                 taken;

  // An item offered to the output and not taken is offered again, unchanged, in the next
  // cycle (hold_q): the choice is kept even if another source or the link state changes,
  // since the FIFO's input follows the valid/ready rules. Dropped items never wait.
  logic                 hold_q;
  logic [          2:0] hold_sel_q;  // {w, aw, ar} of the held item

  // The staged beat's burst has its AW out when some sent AW's burst is unfinished (bursts
  // finish in AW order); otherwise its AW is the AW FIFO's head and leads the beat. An AW goes
  // alone only while no beat is staged, so it is never held back waiting for W data.
  assign w_ok = wf_valid && ((bursts_q != '0) || awh_valid);
  assign aw_alone_ok = awh_valid && !wf_valid;
  assign other_ok = w_ok || aw_alone_ok;
  assign fresh_ar = arh_valid && (!other_ok || prefer_ar_q);
  assign sel_w = hold_q ? hold_sel_q[2] : (w_ok && !fresh_ar);
  assign sel_aw = hold_q ? hold_sel_q[1] : (aw_alone_ok && !fresh_ar);
  assign sel_ar = hold_q ? hold_sel_q[0] : fresh_ar;
  assign sel_lead_aw = sel_w && (bursts_q == '0);
  assign w_dead = sel_lead_aw ? awh_dead : (dead_q != '0);
  assign sel_dead = !hold_q && (!live_i || (sel_w && w_dead) || (sel_aw && awh_dead) ||
                                (sel_ar && arh_dead));
  // A dropped item is consumed at once, without the FIFO.
  assign taken = (sel_w || sel_aw || sel_ar) && (sel_dead || out_in_ready);
  assign out_in_valid = (sel_w || sel_aw || sel_ar) && !sel_dead;
  assign w_take = sel_w && taken;
  assign awh_take = (sel_aw || sel_lead_aw) && taken;
  assign arh_take = sel_ar && taken;
  assign w_fin = w_take && wf.last;

  // Item payload: a beat item with its lead slots (AW first, then WS part 0 and 1), or a
  // header item with its slot in the low bits.
  logic [ML-1:0][SLOT_BITS-1:0] lead_with_aw;
  logic [ML-1:0][SLOT_BITS-1:0] lead_plain;
  logic [LW-1:0]                ws_count;

  assign lead_with_aw = (ML * SLOT_BITS)'({ws_slot[1], ws_slot[0], awh_slot});
  assign lead_plain = (ML * SLOT_BITS)'({ws_slot[1], ws_slot[0]});
  assign ws_count = wf.partial ? LW'(NPARTS) : '0;

  always_comb begin
    // Header items carry zero lead slots, so that a held item's whole payload is stable
    // (the staged beat's slots may change under a held AR).
    item_hdr_o        = 1'b1;
    item_lead_count_o = '0;
    item_lead_o       = '0;
    if (sel_w) begin
      item_hdr_o        = 1'b0;
      item_data_o       = wf.data;
      item_lead_count_o = ws_count + LW'(sel_lead_aw);
      item_lead_o       = sel_lead_aw ? lead_with_aw : lead_plain;
    end else if (sel_aw) begin
      item_data_o = DW'(awh_slot);
    end else begin
      item_data_o = DW'(arh_slot);
    end
  end

  assign bursts_next = bursts_q + BurstBits'(awh_take) - BurstBits'(w_fin);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_sel_q <= '0;
    end else begin
      hold_q     <= out_in_valid && !out_in_ready;
      hold_sel_q <= {sel_w, sel_aw, sel_ar};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bursts_q    <= '0;
      dead_q      <= '0;
      prefer_ar_q <= 1'b0;
    end else begin
      bursts_q <= bursts_next;
      // While the link is not live every open burst is dead; afterwards the dead ones are the
      // oldest (a dead AW header leaves before any live one), and W bursts finish in AW order.
      // A W item that carries its AW counts the burst's deadness in the same cycle.
      if (!live_i) begin
        dead_q <= bursts_next;
      end else begin
        dead_q <= dead_q + BurstBits'(awh_take && awh_dead) - BurstBits'(w_fin && w_dead);
      end
      if (taken) begin
        prefer_ar_q <= !sel_ar;
      end
    end
  end

  // The asynchronous FIFO towards the link clock takes the item directly: its ready is a
  // registered flag and its storage is the register, so no output register is needed here.
  assign item_valid_o = out_in_valid;
  assign out_in_ready = item_ready_i;

  // W data owed by tracked writes ---------------------------------------------------------------
  // Writes allocated in the tracker minus WLAST beats accepted at the port (W may run ahead of
  // AW, so the count may go negative): while w_open_o is low every write the tracker holds has
  // all its W beats accepted, and the drain may answer it. AWs not yet allocated do not count:
  // their W beats may sit behind a full write-data buffer until the drain frees a tag, so
  // counting them here would stall the drain for ever.
  logic signed [OwedBits-1:0] owed_q;
  logic signed [OwedBits-1:0] owed_next;
  logic                       aw_port;  // a write allocated in the tracker
  logic                       wlast_port;
  logic                       w_open_q;

  assign aw_port = aw_alloc;
  assign wlast_port = s_axi.w_valid && s_axi.w_ready && s_axi.w_last;
  assign owed_next = owed_q + OwedBits'(aw_port) - OwedBits'(wlast_port);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      w_open_q <= 1'b0;
    end else begin
      owed_q   <= owed_next;
      w_open_q <= (owed_next > 0);
    end
  end

  assign w_open_o = w_open_q;

endmodule
