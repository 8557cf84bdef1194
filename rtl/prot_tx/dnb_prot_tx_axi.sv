// dnb_prot_tx_axi: request class of the protocol TX bridge (AXI clock domain).
//
// Function: AW and AR enter through skid buffers, take a tag from the tracker and become AW
//   and AR header slots in two small header FIFOs. W beats enter the write-data buffer
//   (dnb_prot_ram_fifo, OUTSTANDING beats); a beat whose WSTRB is not the strobe its burst
//   implies (dnb_prot_strb_gen) is sent as its WS header items (part 0 first) followed by its
//   data item, any other beat as its data item alone. One item per cycle goes into the asynchronous FIFO towards the link clock side.
// Ordering: a W item leaves only while more AW headers have left than W bursts have finished
//   (AXI4 write data follows AW order). Headers and W items take turns when both wait.
// Link loss: while live_i is low, AW and AR are still allocated (the RX bridge answers them
//   from the tracker) and their headers are dropped; a header allocated or waiting while
//   live_i was low stays dead when live_i rises (recorded per header FIFO entry). Every W burst
//   open when live_i fell and every burst whose AW was dropped is dropped beat by beat, so
//   WREADY stays high. hold_i (link back, drain not finished) stops new AW and AR until the
//   drain is done.
// Latency: AW to header item 3 cycles (skid, tracker request, header FIFO); W beat 2 cycles.
// Handshakes: valid/ready everywhere; item_* hold until item_ready_i.
module dnb_prot_tx_axi #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset (AXI clock domain)
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Link state from the RX bridge: requests go to the link; hold new requests
    input  logic                                        live_i,
    input  logic                                        hold_i,
    // AXI4 subordinate port, requests
           dnb_axi_if.sub_req                           s_axi,
    // Tracker allocation
           dnb_trk_if.tx_bridge                         trk,
    // A write held by the tracker still owes W beats on the port
    output logic                                        w_open_o,
    // Request class items towards the link clock side
    output logic                                        item_valid_o,
    input  logic                                        item_ready_i,
    output logic                                        item_hdr_o,
    output logic                [CFG.AXI_DATA_BITS-1:0] item_data_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned SW = DW / 8;
  localparam int unsigned IDW = CFG.AXI_ID_BITS;
  localparam int unsigned ADW = CFG.AXI_ADDR_BITS;
  localparam int unsigned TW = tag_bits(CFG);
  localparam int unsigned NPARTS = strb_slots(CFG);
  localparam int unsigned PartBits = 2;
  localparam int unsigned WS_STRB = 120;
  localparam int unsigned WBits = DW + SW + 1;  // data, strobes, last
  localparam int unsigned ItemBits = DW + 1;
  localparam int unsigned BurstBits = 10;  // open W bursts, two OUTSTANDING windows at most
  localparam int unsigned OwedBits = 10;  // signed: AW accepted minus WLAST accepted

  if (NPARTS > 2) begin : g_chk_parts
    $error("dnb_prot_tx_axi: more than two WS parts per beat");
  end
  if (ADW > 48) begin : g_chk_addr
    $error("dnb_prot_tx_axi: AXI_ADDR_BITS above the 48-bit AW field");
  end

  // AW and AR input registers -------------------------------------------------------------------
  // One AW or AR request as registered at the port: its ID and the fields carried unchanged.
  typedef struct packed {
    logic [ADW-1:0] addr;
    logic [7:0]     len;
    logic [2:0]     size;
    logic [1:0]     burst;
    logic           lock;
    logic [3:0]     cache;
    logic [2:0]     prot;
    logic [3:0]     qos;
    logic [3:0]     region;
  } ax_fields_t;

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
    aw_in.f.addr   = s_axi.aw_addr;
    aw_in.f.len    = s_axi.aw_len;
    aw_in.f.size   = s_axi.aw_size;
    aw_in.f.burst  = s_axi.aw_burst;
    aw_in.f.lock   = s_axi.aw_lock;
    aw_in.f.cache  = s_axi.aw_cache;
    aw_in.f.prot   = s_axi.aw_prot;
    aw_in.f.qos    = s_axi.aw_qos;
    aw_in.f.region = s_axi.aw_region;
    ar_in.id       = s_axi.ar_id;
    ar_in.f.addr   = s_axi.ar_addr;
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
    s.addr   = 48'(ax.addr);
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

  // The tracker allocates a registered request a cycle or more after taking it: a request
  // goes to it only when its header FIFO has room for it and for the one still pending.
  assign aw_room = (awh_count == 2'd0) || ((awh_count == 2'd1) && !aw_pend_q);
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
  assign arh_in = ax_slot(MSG_AR, ar_pend_f_q, trk.rd_alloc_tag);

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

  always_ff @(posedge clk_i) begin
    if (aw_req) begin
      aw_pend_f_q <= aw_q.f;
    end
    if (ar_req) begin
      ar_pend_f_q <= ar_q.f;
    end
  end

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

  // With each AW header: what its burst's implied strobes need (low address bits, size,
  // burst, length bits [3:0]).
  localparam int unsigned AL = $clog2(SW);
  localparam int unsigned InfoBits = AL + 3 + 2 + 4;

  logic [InfoBits-1:0] awh_info;

  dnb_sync_fifo #(
      .WIDTH       (InfoBits + SLOT_BITS),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_awh_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(aw_alloc),
      .in_ready_o(awh_in_ready),
      .in_data_i({
        AL'(aw_pend_f_q.addr), aw_pend_f_q.size, aw_pend_f_q.burst, aw_pend_f_q.len[3:0], awh_in
      }),
      .out_valid_o(awh_valid),
      .out_ready_i(awh_take),
      .out_data_o({awh_info, awh_slot}),
      .count_o(awh_count)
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

  // Write-data buffer and W formatter ---------------------------------------------------------
  logic             wb_valid;
  logic             wb_pop;
  logic [WBits-1:0] wb_data;
  logic [   DW-1:0] wb_wdata;
  logic [   SW-1:0] wb_strb;
  logic             wb_last;
  logic             wb_implied;  // the head beat's WSTRB is its implied strobe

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
      .out_ready_i(wb_pop),
      .out_data_o (wb_data)
  );

  assign {wb_last, wb_strb, wb_wdata} = wb_data;


  logic [ PartBits-1:0] part_q;  // WS parts of the head beat already sent
  logic                 w_is_ws;
  logic [SLOT_BITS-1:0] ws_slot;
  logic [2*WS_STRB-1:0] strb_ext;  // strobes zero-extended to two parts
  logic                 w_take;
  logic                 w_fin;

  assign w_is_ws  = !wb_implied && (part_q < PartBits'(NPARTS));
  assign strb_ext = (2 * WS_STRB)'(wb_strb);

  always_comb begin
    slot_ws_t s;
    s       = '0;
    s.msg   = MSG_WS;
    s.part  = 4'(part_q);
    s.strb  = part_q[0] ? strb_ext[2*WS_STRB-1:WS_STRB] : strb_ext[WS_STRB-1:0];
    ws_slot = s;
  end

  assign wb_pop = w_take && !w_is_ws;
  assign w_fin  = wb_pop && wb_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      part_q <= '0;
    end else if (w_take) begin
      part_q <= w_is_ws ? part_q + PartBits'(1) : '0;
    end
  end

  // Implied strobes of the W bursts in AW order: one entry per AW header taken (live or
  // dead), popped by the burst's last beat, so the head entry is the head beat's burst.
  localparam int unsigned InfoDepth = 2 * CFG.OUTSTANDING;  // open bursts, bursts_q bound

  logic                               info_in_ready;
  logic                               info_valid;
  logic [               InfoBits-1:0] info;
  logic [$clog2(InfoDepth + 1) - 1:0] info_count;
  logic [                     AL-1:0] info_addr;
  logic [                        2:0] info_size;
  logic [                        1:0] info_burst;
  logic [                        3:0] info_len;
  logic [                     SW-1:0] implied;


  dnb_sync_fifo #(
      .WIDTH       (InfoBits),
      .DEPTH       (InfoDepth),
      .FALL_THROUGH(1'b0)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (awh_take),
      .in_ready_o (info_in_ready),
      .in_data_i  (awh_info),
      .out_valid_o(info_valid),
      .out_ready_i(w_fin),
      .out_data_o (info),
      .count_o    (info_count)
  );

  assign {info_addr, info_size, info_burst, info_len} = info;

  dnb_prot_strb_gen #(
      .DATA_BITS(DW)
  ) u_strb_gen (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .addr_i (info_addr),
      .size_i (info_size),
      .burst_i(info_burst),
      .len_i  (info_len),
      .step_i (wb_pop),
      .last_i (wb_last),
      .strb_o (implied)
  );

  assign wb_implied = (wb_strb == implied);

  // Request class multiplexer ------------------------------------------------------------------
  logic [BurstBits-1:0] bursts_q;  // AW headers out minus W bursts finished
  logic [BurstBits-1:0] dead_q;  // the oldest bursts_q that are dropped
  logic [BurstBits-1:0] bursts_next;
  logic                 prefer_w_q;
  logic                 w_ok;
  logic                 awh_ok;
  logic                 hdr_ok;
  logic                 sel_w;
  logic                 sel_aw;
  logic                 sel_ar;
  logic                 sel_dead;
  logic                 out_in_valid;
  logic                 out_in_ready;
  logic                 taken;
  logic [ ItemBits-1:0] out_in;

  // An item offered to the output register and not taken is offered again, unchanged, in the
  // next cycle (hold_q): the choice is kept even if another source or the link state changes,
  // since the skid buffer's input follows the valid/ready rules. Dropped items never wait.
  logic                 hold_q;
  logic [          2:0] hold_sel_q;  // {w, aw, ar} of the held item
  logic                 fresh_w;

  assign w_ok = wb_valid && (bursts_q != '0) && info_valid;
  // An AW header leaves only with room for its burst's strobe entry.
  assign awh_ok = awh_valid && info_in_ready;
  assign hdr_ok = awh_ok || arh_valid;
  assign fresh_w = w_ok && (!hdr_ok || prefer_w_q);
  assign sel_w = hold_q ? hold_sel_q[2] : fresh_w;
  assign sel_aw = hold_q ? hold_sel_q[1] : (!fresh_w && awh_ok);
  assign sel_ar = hold_q ? hold_sel_q[0] : (!fresh_w && !awh_ok && arh_valid);
  assign sel_dead = !hold_q && (!live_i || (sel_w && (dead_q != '0)) || (sel_aw && awh_dead) ||
                                (sel_ar && arh_dead));
  // A dropped item is consumed at once, without the output register.
  assign taken = (sel_w || sel_aw || sel_ar) && (sel_dead || out_in_ready);
  assign out_in_valid = (sel_w || sel_aw || sel_ar) && !sel_dead;
  assign w_take = sel_w && taken;
  assign awh_take = sel_aw && taken;
  assign arh_take = sel_ar && taken;

  always_comb begin
    out_in = '0;
    if (sel_w) begin
      out_in = w_is_ws ? {1'b1, (DW)'(ws_slot)} : {1'b0, wb_wdata};
    end else if (sel_aw) begin
      out_in = {1'b1, (DW)'(awh_slot)};
    end else begin
      out_in = {1'b1, (DW)'(arh_slot)};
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
      bursts_q   <= '0;
      dead_q     <= '0;
      prefer_w_q <= 1'b0;
    end else begin
      bursts_q <= bursts_next;
      // While the link is not live every open burst is dead; afterwards the dead ones are the
      // oldest (a dead AW header leaves before any live one), and W bursts finish in AW order.
      if (!live_i) begin
        dead_q <= bursts_next;
      end else begin
        dead_q <= dead_q + BurstBits'(awh_take && awh_dead) - BurstBits'(w_fin && (dead_q != '0));
      end
      if (taken) begin
        prefer_w_q <= !sel_w;
      end
    end
  end

  // The asynchronous FIFO towards the link clock takes the item directly: its ready is a
  // registered flag and its storage is the register, so no output register is needed here.
  assign item_valid_o = out_in_valid;
  assign out_in_ready = item_ready_i;
  assign {item_hdr_o, item_data_o} = out_in;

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
