// dnb_flit_fill: the flit packer's datapath where the RDI chunk is narrower than a flit.
//
// Function: per class a FIFO of ITEM_DEPTH whole FDI items (a header slot, or a beat with its
//   lead slots, stored as received); the flit register is filled FILL_SLOTS slots per cycle
//   from the head item of one class, a flit started by the packer's grant (DATA: the first
//   class; CTRL: credit slot 0; IDLE). While a DATA flit is built the source is the current
//   class while it has slots, else the other class of the same destination. The flit is
//   closed (valid on out) when full, or when its destination has no slot left and dst_go_i
//   holds (partial-flit timeout, drain, timeout 0). Slots past the fill read as zero.
// Latency: an item accepted in cycle t is in the FIFO at t+1 (its count too), may be granted
//   and moved at t+1 and is in the flit register at t+2; a flit closes in the cycle its last
//   slot is written. A new flit starts in the cycle after the previous one is taken, so
//   out.ready reaches only the valid flag (no path from the retry transmitter's ready into the
//   arbitration and the slot moves).
// Handshakes: ready_o[c] is "FIFO not full" from the registered count; out is valid/ready
//   from the flit register (held while valid and not ready).
// Reset: synchronous; flush_i (link reset) empties the FIFOs and the flit register.
module dnb_flit_fill #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL,
    localparam int unsigned           NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned           FS  = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned           BS  = dnb_cfg_pkg::beat_slots(CFG),
    localparam int unsigned           SB  = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned           ML  = dnb_pkg::MAX_LEAD_SLOTS,
    localparam int unsigned           LW  = dnb_pkg::LEAD_COUNT_BITS,
    localparam int unsigned           CW  = dnb_pkg::SLOT_CNT_BITS,
    localparam int unsigned           ND  = 2
) (
    // Clock and reset
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Link reset: empty everything
    input  logic                                     flush_i,
    // FDI items accepted this cycle, per class
    input  logic           [NCL-1:0]                 item_valid_i,
    input  logic           [NCL-1:0]                 item_hdr_i,
    input  logic           [NCL-1:0][BS-1:0][SB-1:0] item_data_i,
    input  logic           [NCL-1:0][LW-1:0]         item_lead_count_i,
    input  logic           [NCL-1:0][ML-1:0][SB-1:0] item_lead_i,
    output logic           [NCL-1:0]                 ready_o,
    // Registered slots per class in the FIFOs (not yet in the flit)
    output logic           [NCL-1:0][CW-1:0]         occ_o,
    // Flit start, from the packer's arbitration
    output logic                                     start_ok_o,
    input  logic                                     start_data_i,
    input  logic           [    1:0]                 start_cls_i,
    input  logic                                     start_ctrl_i,
    input  logic                                     start_idle_i,
    input  logic           [ SB-1:0]                 ctrl_slot_i,
    // Emission condition per destination (0 memory-mapped, 1 stream)
    input  logic           [ ND-1:0]                 dst_go_i,
    // Flits to the retry transmitter
           dnb_flit_if.src                           out,
    input  dnb_pkg::fmt_e                            fmt_i,
    // Status: a DATA flit of a destination closed; the flit under build holds a
    // destination's slots; a DATA flit is in the flit register (building or waiting)
    output logic           [ ND-1:0]                 close_dst_o,
    output logic           [ ND-1:0]                 build_dst_o,
    output logic                                     data_o,
    // Slots moved into the flit this cycle, per class, and the flit slots they fill
    output logic           [NCL-1:0][CW-1:0]         move_cnt_o,
    output logic           [NCL-1:0][FS-1:0]         move_mine_o
);
  import dnb_pkg::*;

  localparam int unsigned ITEM_DEPTH = 2;  // items per class FIFO
  localparam int unsigned FILL_SLOTS = 2;  // slots moved into the flit per cycle
  localparam int unsigned TYPE_BITS = 3;
  localparam int unsigned H68_BITS = 8 * H68_BYTES;
  localparam int unsigned FLIT_BITS = 8 * dnb_cfg_pkg::flit_max_bytes(CFG);
  localparam int unsigned FW = $clog2(FS + 1);  // fill position
  localparam int unsigned DST_MM = 0;
  localparam int unsigned DST_STR = 1;

  if (dnb_cfg_pkg::fmt256_supported(CFG)) begin : g_chk_fmt
    $error("dnb_flit_fill: for the 68-byte flit datapath only");
  end
  if (FS != SLOTS68) begin : g_chk_fs
    $error("dnb_flit_fill: FS must be the 68-byte flit's slot count");
  end
  if (FILL_SLOTS > FS || FILL_SLOTS < 1) begin : g_chk_fill
    $error("dnb_flit_fill: FILL_SLOTS must be 1 .. FS");
  end
  if (ITEM_DEPTH * (BS + ML) >= (1 << CW)) begin : g_chk_cw
    $error("dnb_flit_fill: FIFO slot counts do not fit CW bits");
  end

  // Destination of a class (formats section): REQ and RSP memory-mapped, STREAM stream.
  function automatic int unsigned dst_of(int unsigned c);
    return (c == int'(CL_STR)) ? DST_STR : DST_MM;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per class: item FIFO, head item offset, next FILL_SLOTS slots of the head
  // ---------------------------------------------------------------------------------------
  logic [NCL-1:0][        CW-1:0]         occ_q;
  logic [NCL-1:0][        CW-1:0]         rem;  // slots of the head item not yet moved
  logic [NCL-1:0][FILL_SLOTS-1:0][SB-1:0] nxt;  // the head's next slots, in stream order
  logic [NCL-1:0][FILL_SLOTS-1:0]         nxt_hdr;
  logic [NCL-1:0][        CW-1:0]         mv;  // slots moved from the class this cycle
  logic [NCL-1:0]                         pop;
  logic [NCL-1:0][        CW-1:0]         hofs;  // slots of each head item already moved
  logic [NCL-1:0][        CW-1:0]         head_slots;  // slots of each head item (0: none)

  for (genvar c = 0; c < NCL; c++) begin : g_class
    // Lead slots above LS are never used by the class (asserted on the FDI) and not stored.
    localparam int unsigned LS = class_lead_slots_cfg(CFG, c);
    localparam int unsigned IS = BS + LS;  // slots of the class's largest item
    localparam int unsigned IW = $clog2(IS + 1);
    localparam int unsigned WIDTH = 1 + LW + (LS + BS) * SB;

    logic                                    head_valid;
    logic [               WIDTH-1:0]         head;
    logic                                    h_hdr;
    logic [                  LW-1:0]         h_lead_count;
    logic [                  LS-1:0][SB-1:0] h_lead;
    logic [                  BS-1:0][SB-1:0] h_data;
    logic [                  CW-1:0]         h_slots;
    logic [                  IW-1:0]         hofs_q;  // slots of the head item already moved
    logic [                  CW-1:0]         in_slots;
    logic [$clog2(ITEM_DEPTH+1)-1:0]         items;  // the FIFO's count (the slot count is occ_q)
    logic                                    unused_items;

    assign unused_items = ^items;
    if (LS < ML) begin : g_unused_lead
      logic unused_lead;
      assign unused_lead = ^item_lead_i[c][ML-1:LS];
    end

    dnb_sync_fifo #(
        .WIDTH       (WIDTH),
        .DEPTH       (ITEM_DEPTH),
        .FALL_THROUGH(1'b0)
    ) u_items (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (item_valid_i[c]),
        .in_ready_o (ready_o[c]),
        .in_data_i  ({item_hdr_i[c], item_lead_count_i[c], item_lead_i[c][LS-1:0], item_data_i[c]}),
        .out_valid_o(head_valid),
        .out_ready_i(pop[c]),
        .out_data_o (head),
        .count_o    (items)
    );

    assign {h_hdr, h_lead_count, h_lead, h_data} = head;
    assign h_slots = h_hdr ? CW'(1) : CW'(BS) + CW'(h_lead_count);
    assign rem[c] = head_valid ? h_slots - CW'(hofs_q) : '0;
    assign hofs[c] = CW'(hofs_q);
    assign head_slots[c] = head_valid ? h_slots : '0;

    // Item slot j in stream order: the header slot (in data slot 0), or lead slots, then
    // the data slots. One AND-OR per bit over the item's slots, selected by registers only.
    always_comb begin
      nxt[c]     = '0;
      nxt_hdr[c] = '0;
      for (int unsigned i = 0; i < FILL_SLOTS; i++) begin
        logic [IW:0] j;
        j = (IW + 1)'(hofs_q) + (IW + 1)'(i);
        if (h_hdr) begin
          if (j == '0) begin
            nxt[c][i]     = h_data[0];
            nxt_hdr[c][i] = 1'b1;
          end
        end else begin
          for (int unsigned l = 0; l < LS; l++) begin
            if ((j == (IW + 1)'(l)) && (LW'(l) < h_lead_count)) begin
              nxt[c][i]     = nxt[c][i] | h_lead[l];
              nxt_hdr[c][i] = 1'b1;
            end
          end
          for (int unsigned d = 0; d < BS; d++) begin
            if (j == (IW + 1)'(h_lead_count) + (IW + 1)'(d)) begin
              nxt[c][i] = nxt[c][i] | h_data[d];
            end
          end
        end
      end
    end

    assign pop[c] = (mv[c] != '0) && (mv[c] == rem[c]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        hofs_q <= '0;
      end else if (pop[c]) begin
        hofs_q <= '0;
      end else begin
        hofs_q <= hofs_q + IW'(mv[c]);
      end
    end

    assign in_slots = !item_valid_i[c] ? '0 :
                      (item_hdr_i[c] ? CW'(1) : CW'(BS) + CW'(item_lead_count_i[c]));

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        occ_q[c] <= '0;
      end else begin
        occ_q[c] <= occ_q[c] + in_slots - mv[c];
      end
    end
  end

  assign occ_o = occ_q;

  // ---------------------------------------------------------------------------------------
  // Fill control
  // ---------------------------------------------------------------------------------------
  logic                         valid_q;  // the flit is closed and offered on out
  logic                         build_q;  // a DATA flit is being filled
  logic [FW-1:0]                fill_q;  // slots filled
  logic [   1:0]                src_q;  // class the flit is filled from
  logic [   1:0]                kind_q;
  logic                         proto_q;  // destination of the DATA flit
  logic [FS-1:0][TYPE_BITS-1:0] type_q;
  logic                         start;
  logic                         start_new;  // a DATA flit starts
  logic                         moving;
  logic [   1:0]                src;
  logic [   1:0]                alt;  // the other class of the source's destination
  logic                         has_alt;
  logic [FW-1:0]                base;
  logic [CW-1:0]                room;
  logic [CW-1:0]                n;
  logic [FW-1:0]                fill_next;
  logic [CW-1:0]                left;  // slots of the destination left after this move
  logic                         close;
  logic                         dst;

  // The flit register is free in the cycle after its flit was taken: out.ready reaches only
  // valid_q, and no start, move or arbitration waits for it.
  assign start_ok_o = !flush_i && !valid_q && !build_q;
  assign start      = start_ok_o && (start_data_i || start_ctrl_i || start_idle_i);

  // Source class: the grant when a DATA flit starts; while building, the current class if it
  // has slots, else the other class of the destination (REQ and RSP share flits).
  assign start_new  = start_ok_o && start_data_i;

  always_comb begin
    logic [1:0] cur;
    cur     = start_new ? start_cls_i : src_q;
    has_alt = (cur != 2'(CL_STR));
    alt     = (cur == 2'(CL_REQ)) ? 2'(CL_RSP) : 2'(CL_REQ);
    src     = cur;
    if (!start_new && (rem[cur] == '0) && has_alt && (rem[alt] != '0)) begin
      src = alt;
    end
  end

  assign moving = start_ok_o ? start_data_i : (build_q && !flush_i);
  assign base   = start_ok_o ? '0 : fill_q;
  assign room   = CW'(FS) - CW'(base);

  always_comb begin
    n = '0;
    if (moving) begin
      n = rem[src];
      if (n > CW'(FILL_SLOTS)) n = CW'(FILL_SLOTS);
      if (n > room) n = room;
    end
  end

  for (genvar c = 0; c < NCL; c++) begin : g_mv
    assign mv[c] = (src == 2'(c)) ? n : '0;
  end

  assign fill_next = base + FW'(n);
  assign dst = (src == 2'(CL_STR));
  // Slots of the destination still buffered after this move (the registered counts).
  assign left = (dst ? occ_q[CL_STR] : occ_q[CL_REQ] + occ_q[CL_RSP]) - n;
  assign close     = moving && (fill_next != '0) &&
                     ((fill_next == FW'(FS)) || ((left == '0) && dst_go_i[dst]));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_q <= 1'b0;
      build_q <= 1'b0;
      fill_q  <= '0;
    end else if (valid_q) begin
      valid_q <= !out.ready;
    end else if (start_ok_o) begin
      valid_q <= start_ctrl_i || start_idle_i || close;
      build_q <= start_data_i && !close;
      fill_q  <= start_data_i ? fill_next : '0;
    end else if (build_q) begin
      valid_q <= close;
      build_q <= !close;
      fill_q  <= fill_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      src_q   <= 2'(CL_REQ);
      kind_q  <= FK_IDLE;
      proto_q <= 1'b0;
    end else begin
      if (moving) src_q <= src;
      if (start) begin
        kind_q  <= start_data_i ? FK_DATA : (start_ctrl_i ? FK_CTRL : FK_IDLE);
        proto_q <= start_data_i && dst;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Slot writes: flit slot k takes the source's next slot k - base
  // ---------------------------------------------------------------------------------------
  logic [FILL_SLOTS-1:0][SB-1:0] sel;
  logic [FILL_SLOTS-1:0]         sel_hdr;
  logic [        FS-1:0][SB-1:0] slot_q;
  logic [        FS-1:0]         wr;

  always_comb begin
    sel     = '0;
    sel_hdr = '0;
    for (int unsigned c = 0; c < NCL; c++) begin
      if (src == 2'(c)) begin
        sel     = sel | nxt[c];
        sel_hdr = sel_hdr | nxt_hdr[c];
      end
    end
  end

  for (genvar k = 0; k < FS; k++) begin : g_slot
    logic [       SB-1:0] d;
    logic [TYPE_BITS-1:0] t;
    logic                 first;

    // Slot k is written by the move's first slot at the fill position, else by its second.
    assign first = (base == FW'(k));
    assign wr[k] = moving && (CW'(k) >= CW'(base)) && (CW'(k) < CW'(base) + n);

    if (k == 0) begin : g_first
      assign d = (start_ok_o && start_ctrl_i) ? ctrl_slot_i : sel[0];
    end else begin : g_next
      assign d = first ? sel[0] : sel[FILL_SLOTS-1];
    end
    assign t = TYPE_BITS'(2 * src) + ((first ? sel_hdr[0] : sel_hdr[FILL_SLOTS-1]) ?
                                      TYPE_BITS'(1) : TYPE_BITS'(2));

    dnb_tech_reg_en #(
        .WIDTH(SB)
    ) u_slot (
        .clk_i(clk_i),
        .en_i (wr[k] || ((k == 0) && start && start_ctrl_i)),
        .d_i  (d),
        .q_o  (slot_q[k])
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        type_q[k] <= ST_EMPTY;
      end else if (wr[k]) begin
        type_q[k] <= t;
      end else if (start) begin
        type_q[k] <= ST_EMPTY;
      end
    end
  end

  for (genvar c = 0; c < NCL; c++) begin : g_mine
    assign move_cnt_o[c]  = mv[c];
    assign move_mine_o[c] = (src == 2'(c)) ? wr : '0;
  end

  // ---------------------------------------------------------------------------------------
  // Flit output: header from the registers, slots masked past the fill
  // ---------------------------------------------------------------------------------------
  h68_t                 h68;
  logic [FLIT_BITS-1:0] flit;

  always_comb begin
    h68          = '0;
    h68.kind     = kind_q;
    h68.proto_id = proto_q;
    for (int unsigned k = 0; k < FS; k++) begin
      h68.slot_map[TYPE_BITS*k+:TYPE_BITS] = type_q[k];
    end
  end

  always_comb begin
    flit               = '0;
    flit[H68_BITS-1:0] = h68;
    for (int unsigned k = 0; k < FS; k++) begin
      // An empty slot is zero; CTRL slot 0 carries the credit fields.
      if ((type_q[k] != ST_EMPTY) || ((k == 0) && (kind_q == FK_CTRL))) begin
        flit[H68_BITS+SB*k+:SB] = slot_q[k];
      end
    end
  end

  assign out.valid            = valid_q;
  assign out.flit             = flit;
  assign out.fmt              = fmt_i;
  assign out.bad              = 1'b0;
  assign out.replay           = 1'b0;

  assign close_dst_o[DST_MM]  = close && !dst;
  assign close_dst_o[DST_STR] = close && dst;
  assign build_dst_o[DST_MM]  = build_q && !proto_q;
  assign build_dst_o[DST_STR] = build_q && proto_q;
  assign data_o               = build_q || (valid_q && (kind_q == FK_DATA));

endmodule
