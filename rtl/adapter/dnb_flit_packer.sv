// dnb_flit_packer: flit packer and arbiter of the adapter's transmit path.
//
// Function: a dnb_wrr_arbiter over the classes (REQ, RSP, STREAM) with slots and the credit-
//   return request picks, per flit, the class that fills the flit first; the next classes of
//   its destination fill the rest. A DATA flit goes out when it is full, when the buffered
//   slots have waited PARTIAL_FLIT_TIMEOUT cycles since they arrived or since the last DATA
//   flit (0: at once), or while stop_i drains the buffers. A credit-return grant, or a due
//   return with no DATA flit ready, sends a CTRL flit with all three released counts; a return
//   is due when a changed count has waited credit_timeout_i cycles, or when a count has not
//   been sent for 16 x credit_timeout_i + 15 cycles (periodic resend: CTRL flits are not
//   replayed). With nothing else to send and idle_fill_i an IDLE flit goes out. 256B: each
//   DATA flit header carries one class's count, rotating REQ, RSP, STREAM.
// Datapath, by configuration: a flit per cycle (the RDI chunk holds a flit): per class a
//   dnb_slot_buffer of 3 beats with FDI bypass, the allocation of all classes in one cycle;
//   else (the flit spans several RDI chunks) dnb_flit_fill: per class a FIFO of whole items,
//   the flit register filled a few slots per cycle, arbitration per flit from registered
//   counts.
// Latency: slot buffers 1 cycle (an item accepted in cycle t is in the flit register at t+1);
//   dnb_flit_fill 2 cycles to the flit register, the flit offered when it closes.
// Handshakes: fdi.tx_ready[c]: room for a whole item (registered occupancy), stop_i and
//   link_reset_i low. out is valid/ready from the flit register (no seq, ack fields or CRC).
// Reset: synchronous; link_reset_i also empties the buffers, flit register and credit state.
module dnb_flit_packer #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // FDI: transmit items and the local released credit counts
    dnb_fdi_if.adapter_tx fdi,
    // Flits to the retry transmitter
    dnb_flit_if.src out,
    // Control fields
    input logic [15:0] arb_weight_i,  // 4 bits each: REQ, RSP, STREAM, credits
    input logic [7:0] partial_timeout_i,  // cycles a partial flit may wait
    input logic [15:0] credit_timeout_i,  // cycles a changed count may stay unsent
    input dnb_pkg::fmt_e fmt_i,  // format in force
    input logic idle_fill_i,  // send IDLE flits when nothing is ready
    // From the link state manager
    input logic stop_i,  // level: take no FDI item, drain buffers
    input logic link_reset_i,  // level: link down, empty everything
    // Status
    output logic idle_o  // no slot buffered, no DATA flit waiting
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned NCL = NUM_CLASSES;
  localparam int unsigned SB = SLOT_BITS;
  localparam int unsigned CB = CRED_CNT_BITS;
  localparam int unsigned FS = flit_slots(CFG);
  localparam int unsigned BS = beat_slots(CFG);
  localparam int unsigned FLIT_BITS = 8 * flit_max_bytes(CFG);
  // Width of slot counts and positions: that of the class buffers' count ports (occupancy,
  // available slots, take, place), which hold a class buffer's depth and two classes'
  // available slots (checked below).
  localparam int unsigned CW = SLOT_CNT_BITS;
  localparam int unsigned NREQ = NCL + 1;  // three classes and credit return
  localparam int unsigned CRED_REQ = NCL;  // requester index of credit return
  localparam bit HAS256 = fmt256_supported(CFG);
  localparam int unsigned H256_BITS = 8 * H256_BYTES;
  localparam int unsigned H68_BITS = 8 * H68_BYTES;
  localparam int unsigned TYPE_BITS = 3;

  // The flit spans several RDI chunks (68-byte flits on a narrower RDI): the flit register is
  // filled over several cycles (dnb_flit_fill) instead of one flit per cycle.
  localparam bit Narrow = !HAS256 && (rdi_bytes(CFG) < flit_max_bytes(CFG));
  localparam int unsigned NDST = 2;
  localparam int unsigned DST_MM = 0;  // memory-mapped AXI: REQ and RSP
  localparam int unsigned DST_STR = 1;  // AXI4-Stream: STREAM

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  // Protocol ID of a class's destination: 0 memory-mapped AXI (REQ, RSP), 1 AXI4-Stream.
  function automatic int unsigned dst_of(int unsigned c);
    return (c == int'(CL_STR)) ? 1 : 0;
  endfunction

  if (FS > 15) begin : g_chk_fs
    $error("dnb_flit_packer: at most 15 slots per flit");
  end
  if ((3 * beat_slots(CFG) + 2 * MAX_LEAD_SLOTS >= 2 ** CW) || (2 * FS >= 2 ** CW)) begin : g_chk_cw
    $error("dnb_flit_packer: slot counts do not fit CW bits");
  end

  // ---------------------------------------------------------------------------------------
  // Class buffers (in the datapath branch below): accepted items, registered occupancy
  // ---------------------------------------------------------------------------------------
  logic [ NCL-1:0]         item_acc;
  logic [ NCL-1:0]         buf_ready;
  logic [ NCL-1:0][CW-1:0] occ;  // registered slots buffered per class
  logic [ NCL-1:0][CW-1:0] cnt;  // slots given by each class: to this flit, or this cycle
  logic [ NCL-1:0][FS-1:0] mine;  // flit slots filled by each class
  logic                    alloc_valid;  // cnt and mine describe slots moved this cycle
  logic [NDST-1:0]         build_dst;  // a flit under construction holds the destination's
  logic                    data_held;  // a DATA flit in the flit register
  logic [  CW-1:0]         fs_eff;
  logic                    lay256;  // 256-byte layout (256B or Raw at 256-byte datapath)

  // The format, registered twice (dnb_replica_reg): one copy for the control logic (slot
  // counts, emission, arbitration, header credit rotation), one for the flit-wide layout
  // select, so that no single net fans out to both. The format changes only while the link
  // is outside ACTIVE, where link_reset_i holds the packer empty, so the copies' cycle of lag
  // is never seen by a flit.
  // (dnb_flit_fill, for flits that span several RDI chunks, has a single layout: one copy.)
  localparam int unsigned CpCtl = 0;
  localparam int unsigned CpDp = 1;
  localparam int unsigned Copies = Narrow ? 1 : 2;
  logic [Copies-1:0][$bits(fmt_e)-1:0] fmt_q;  // per copy

  dnb_replica_reg #(
      .WIDTH    ($bits(fmt_e)),
      .COPIES   (Copies),
      .RESET_VAL(FMT_RAW)
  ) u_fmt_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (fmt_i),
      .q_o   (fmt_q)
  );

  assign lay256 = HAS256 && (fmt_q[CpCtl] != FMT_68);
  assign fs_eff = lay256 ? CW'(FS) : CW'(SLOTS68);

  for (genvar c = 0; c < NCL; c++) begin : g_ready
    assign fdi.tx_ready[c] = buf_ready[c] && !stop_i && !link_reset_i;
    assign item_acc[c]     = fdi.tx_valid[c] && fdi.tx_ready[c];
  end

  // ---------------------------------------------------------------------------------------
  // Emission conditions: full flit, partial-flit timeout, drain; per destination
  // ---------------------------------------------------------------------------------------
  // Destinations (formats section): REQ and RSP slots go to the memory-mapped AXI destination
  // (protocol ID 0), STREAM slots to the AXI4-Stream destination (protocol ID 1); a flit never
  // mixes them, so the emission condition and the partial-flit age are per destination. A
  // flit of one destination never clears the other's age: a lone item of one destination
  // leaves within the timeout (plus the arbitration wait) however busy the other is.
  localparam int unsigned AGE_BITS = $bits(partial_timeout_i);
  localparam logic [AGE_BITS-1:0] AGE_MAX = '1;

  logic                          any_buffered;
  logic                          data_go;
  logic                          load;
  logic                          load_data;
  logic                          load_ctrl;
  logic [NDST-1:0]               dst_buffered;
  logic [NDST-1:0]               dst_expired;
  logic [NDST-1:0]               dst_load;  // a DATA flit of the destination is loaded
  logic [NDST-1:0][AGE_BITS-1:0] age_q;
  logic [NDST-1:0][      CW-1:0] dst_sum;
  logic [NDST-1:0]               dst_go;

  // Slots of a destination: buffered, or in a flit still being filled (dnb_flit_fill).
  // dst_sum (the slots a flit of the destination could take now) comes from the datapath.
  assign dst_buffered[DST_MM]  = (occ[CL_REQ] != '0) || (occ[CL_RSP] != '0) || build_dst[DST_MM];
  assign dst_buffered[DST_STR] = (occ[CL_STR] != '0) || build_dst[DST_STR];
  assign any_buffered          = |dst_buffered;

  for (genvar d = 0; d < NDST; d++) begin : g_dst
    assign dst_expired[d] = (partial_timeout_i == '0) ||
                            (dst_buffered[d] && (age_q[d] >= partial_timeout_i - 1'b1));
    assign dst_go[d] = (dst_sum[d] != '0) && ((dst_sum[d] >= fs_eff) || dst_expired[d] || stop_i);

    // Cycles the destination's buffered slots have waited since they arrived or since the
    // destination's last DATA flit, whichever is later.
    always_ff @(posedge clk_i) begin
      if (!rst_ni || link_reset_i) begin
        age_q[d] <= '0;
      end else if (dst_load[d] || !dst_buffered[d]) begin
        age_q[d] <= '0;
      end else if (age_q[d] != AGE_MAX) begin
        age_q[d] <= age_q[d] + 1'b1;
      end
    end
  end
  assign data_go = |dst_go;

  // ---------------------------------------------------------------------------------------
  // Credit return: per class the last count sent and the age of an unsent change
  // ---------------------------------------------------------------------------------------
  logic [NCL-1:0][CB-1:0] cred_sent_q;
  logic [NCL-1:0][  15:0] cred_age_q;
  logic [NCL-1:0][  19:0] cred_quiet_q;  // cycles since the class's count was last sent
  logic [NCL-1:0]         cred_changed;
  logic [NCL-1:0]         cred_late;
  logic [NCL-1:0]         cred_refresh;
  logic [   19:0]         refresh_after;
  logic                   cred_due;
  logic [    1:0]         rot_q;  // class whose count the next 256B DATA flit carries
  logic                   hdr_cred;  // this DATA flit carries a header count

  for (genvar c = 0; c < NCL; c++) begin : g_cred
    logic sent_now;

    assign cred_changed[c] = (fdi.cred_released[c] != cred_sent_q[c]);
    assign cred_late[c]    = cred_changed[c] && (cred_age_q[c] >= credit_timeout_i);
    // A count is resent even unchanged once no flit has carried it for refresh_after cycles:
    // a CTRL flit is never replayed, so a count lost with one is repaired by the next resend.
    assign cred_refresh[c] = (cred_quiet_q[c] >= refresh_after);
    assign sent_now        = load_ctrl || (load_data && hdr_cred && (rot_q == 2'(c)));

    always_ff @(posedge clk_i) begin
      if (!rst_ni || link_reset_i) begin
        cred_sent_q[c] <= '0;
      end else if (sent_now) begin
        cred_sent_q[c] <= fdi.cred_released[c];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || link_reset_i) begin
        cred_age_q[c] <= '0;
      end else if (sent_now || !cred_changed[c]) begin
        cred_age_q[c] <= '0;
      end else if (cred_age_q[c] != 16'hFFFF) begin
        cred_age_q[c] <= cred_age_q[c] + 16'd1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || link_reset_i || sent_now) begin
        cred_quiet_q[c] <= '0;
      end else if (!cred_refresh[c]) begin
        cred_quiet_q[c] <= cred_quiet_q[c] + 20'd1;
      end
    end
  end

  // 16 x CREDIT_TIMEOUT + 15 cycles: well above the change timeout, so in steady traffic the
  // header rotation (256B) or the change-driven CTRL flits carry every count first.
  assign refresh_after = {credit_timeout_i, 4'hF};

  assign cred_due = |(cred_late | cred_refresh);
  assign hdr_cred = (fmt_q[CpCtl] == FMT_256);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      rot_q <= 2'(CL_REQ);
    end else if (load_data && hdr_cred) begin
      rot_q <= (rot_q == 2'(CL_STR)) ? 2'(CL_REQ) : rot_q + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Arbitration among the classes and credit return
  // ---------------------------------------------------------------------------------------
  // A class requests only while its destination's emission condition holds (dst_go), so
  // every class grant is used; the allocation below is computed for every possible first
  // class in parallel with the arbiter. A grant is used (and the arbiter advanced) only when
  // a flit of that requester goes out; without data_go a due credit return goes out
  // regardless of the grant, without advancing the arbiter.
  logic [NREQ-1:0]      arb_req;
  logic [NREQ-1:0]      arb_grant;
  logic [     1:0]      arb_idx;
  logic [NREQ-1:0][3:0] arb_weight;
  logic                 out_free;
  logic                 grant_data;
  logic                 grant_cred;
  logic                 send_ctrl;

  // A class has slots when its buffer holds some or (slot buffers, with their bypass) an item
  // arrives (avail != 0, without waiting for the addition); dnb_flit_fill takes the
  // registered count only.
  for (genvar c = 0; c < NCL; c++) begin : g_req
    assign arb_req[c] = ((occ[c] != '0) || (!Narrow && item_acc[c])) && dst_go[dst_of(c)];
  end
  assign arb_req[CRED_REQ] = cred_due;

  for (genvar r = 0; r < NREQ; r++) begin : g_weight
    assign arb_weight[r] = arb_weight_i[4*r+:4];
  end

  dnb_wrr_arbiter #(
      .N          (NREQ),
      .WEIGHT_BITS(4)
  ) u_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .weight_i   (arb_weight),
      .advance_i  (out_free && !link_reset_i && (grant_data || grant_cred)),
      .grant_o    (arb_grant),
      .grant_idx_o(arb_idx)
  );

  assign grant_data = data_go && (arb_grant[NCL-1:0] != '0);
  assign grant_cred = data_go && arb_grant[CRED_REQ];
  assign send_ctrl  = grant_cred || (!data_go && cred_due);
  assign load       = out_free && !link_reset_i && (grant_data || send_ctrl || idle_fill_i);
  assign load_data  = load && grant_data;
  assign load_ctrl  = load && send_ctrl;

  // The credit fields of a CTRL flit: the three released counts.
  ctrl_slot_t ctrl_slot;

  always_comb begin
    ctrl_slot            = '0;
    ctrl_slot.cred_valid = 1'b1;
    ctrl_slot.cred_req   = fdi.cred_released[CL_REQ];
    ctrl_slot.cred_rsp   = fdi.cred_released[CL_RSP];
    ctrl_slot.cred_str   = fdi.cred_released[CL_STR];
  end

  // ---------------------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------------------
  if (!Narrow) begin : g_wide
    // ---------------------------------------------------------------------------------------
    // Class slot buffers
    // ---------------------------------------------------------------------------------------
    logic [NCL-1:0][FS-1:0][SB-1:0] view;
    logic [NCL-1:0][FS-1:0]         view_hdr;
    logic [NCL-1:0][CW-1:0]         start;  // first flit slot of each class (allocation, below)
    logic [NCL-1:0][CW-1:0]         avail_raw;
    logic [NCL-1:0][CW-1:0]         avail;
    logic [NCL-1:0][CW-1:0]         take;

    for (genvar c = 0; c < NCL; c++) begin : g_class
      // Lead header slots of the class's beat items in this configuration (interfaces section,
      // FDI: REQ an AW and its WS slots, RSP and STREAM one). The buffer holds three beats, and
      // at least two of the class's largest items (a beat led by LS header slots).
      localparam int unsigned LS = class_lead_slots_cfg(CFG, c);
      localparam int unsigned DEPTH = (3 * BS > 2 * (BS + LS)) ? 3 * BS : 2 * (BS + LS);

      // Lead slots above LS are never used by the class (asserted on the FDI) and not read
      // (lint waiver).
      dnb_slot_buffer #(
          .DEPTH     (DEPTH),
          .BEAT_SLOTS(BS),
          .VIEW_SLOTS(FS),
          .LEAD_SLOTS(LS)
      ) u_slot_buffer (
          .clk_i            (clk_i),
          .rst_ni           (rst_ni),
          .flush_i          (link_reset_i),
          .item_valid_i     (item_acc[c]),
          .item_hdr_i       (fdi.tx_hdr[c]),
          .item_data_i      (fdi.tx_data[c]),
          .item_lead_count_i(fdi.tx_lead_count[c]),
          .item_lead_i      (fdi.tx_lead[c][LS-1:0]),
          .ready_o          (buf_ready[c]),
          .place_i          (start[c]),
          .view_o           (view[c]),
          .view_hdr_o       (view_hdr[c]),
          .avail_o          (avail_raw[c]),
          .take_i           (take[c]),
          .occ_o            (occ[c])
      );

      assign avail[c] = (avail_raw[c] > fs_eff) ? fs_eff : avail_raw[c];
    end

    // ---------------------------------------------------------------------------------------
    // Slot allocation: the granted class first, then the next classes in index order
    // ---------------------------------------------------------------------------------------
    // The allocation is computed for each of the three possible first classes in parallel with
    // the arbiter, and the grant selects one of them: the chain of small additions and minima
    // does not wait for the arbitration.
    logic [NCL-1:0][NCL-1:0][CW-1:0] cnt_rot;  // [first class][class]: slots given
    logic [NCL-1:0][NCL-1:0][CW-1:0] start_rot;  // [first class][class]: first flit slot
    logic [NCL-1:0][NCL-1:0][FS-1:0] mine_rot;  // [first class][class]: flit slots owned

    for (genvar r = 0; r < NCL; r++) begin : g_rot
      localparam int unsigned C0 = r;
      localparam int unsigned C1 = (r + 1) % NCL;
      localparam int unsigned C2 = (r + 2) % NCL;
      // Only classes of the first class's destination share its flit.
      localparam bit Same1 = (dst_of(C1) == dst_of(C0));
      localparam bit Same2 = (dst_of(C2) == dst_of(C0));
      logic [CW-1:0] cp0;
      logic [CW-1:0] cp1;
      logic [CW-1:0] cp2;

      assign cp0 = avail[C0];
      if (Same1) begin : g_same1
        logic [CW-1:0] room1;
        assign room1 = fs_eff - cp0;
        assign cp1   = (avail[C1] > room1) ? room1 : avail[C1];
      end else begin : g_other1
        assign cp1 = '0;
      end
      if (Same2) begin : g_same2
        logic [CW-1:0] room2;
        assign room2 = fs_eff - cp0 - cp1;
        assign cp2   = (avail[C2] > room2) ? room2 : avail[C2];
      end else begin : g_other2
        assign cp2 = '0;
      end

      assign cnt_rot[r][C0]   = cp0;
      assign cnt_rot[r][C1]   = cp1;
      assign cnt_rot[r][C2]   = cp2;
      assign start_rot[r][C0] = '0;
      assign start_rot[r][C1] = cp0;
      assign start_rot[r][C2] = cp0 + cp1;

      // Flit slots owned by each class in this order: [0, cp0), [cp0, cp0+cp1), then cp2 more.
      for (genvar k = 0; k < FS; k++) begin : g_own
        assign mine_rot[r][C0][k] = (CW'(k) < cp0);
        assign mine_rot[r][C1][k] = (CW'(k) >= cp0) && (CW'(k) < cp0 + cp1);
        assign mine_rot[r][C2][k] = (CW'(k) >= cp0 + cp1) && (CW'(k) < cp0 + cp1 + cp2);
      end
    end

    assign cnt   = (arb_idx < 2'(NCL)) ? cnt_rot[arb_idx] : '0;
    assign start = (arb_idx < 2'(NCL)) ? start_rot[arb_idx] : '0;
    assign mine  = (arb_idx < 2'(NCL)) ? mine_rot[arb_idx] : '0;

    for (genvar c = 0; c < NCL; c++) begin : g_take
      assign take[c] = load_data ? cnt[c] : '0;
    end

    // ---------------------------------------------------------------------------------------
    // Slot mux: each class's view, placed at its start slot by the slot buffer's rotation
    // ---------------------------------------------------------------------------------------
    logic [FS-1:0][       SB-1:0] slots;
    logic [FS-1:0][TYPE_BITS-1:0] types;

    // Slot types: class c gives 2c+1 for a header slot and 2c+2 for a data slot.
    always_comb begin
      slots = '0;
      types = '0;
      for (int unsigned k = 0; k < FS; k++) begin
        for (int unsigned c = 0; c < NCL; c++) begin
          if (mine[c][k]) begin
            slots[k] = slots[k] | view[c][k];
            types[k] = types[k] | TYPE_BITS'(2 * c + (view_hdr[c][k] ? 1 : 2));
          end
        end
      end
    end

    // ---------------------------------------------------------------------------------------
    // Flit assembly
    // ---------------------------------------------------------------------------------------
    logic       [   FLIT_BITS-1:0]         flit_d;
    logic       [   FLIT_BITS-1:0]         flit_q;
    logic                                  valid_q;
    logic                                  data_q;  // the flit register holds a DATA flit
    logic       [          FS-1:0][SB-1:0] body;
    logic       [FS*TYPE_BITS-1:0]         slot_map;
    flit_kind_e                            kind;
    h256_t                                 h256;
    h68_t                                  h68;

    always_comb begin
      kind     = FK_IDLE;
      body     = '0;
      slot_map = '0;
      if (load_data) begin
        kind     = FK_DATA;
        body     = slots;
        slot_map = types;
      end else if (load_ctrl) begin
        kind    = FK_CTRL;
        body[0] = ctrl_slot;
      end
    end

    always_comb begin
      h256            = '0;
      h256.kind       = kind;
      h256.proto_id   = load_data && (arb_idx == CL_STR);
      h256.cred_class = CL_NONE;
      if (load_data && hdr_cred) begin
        h256.cred_class = rot_q;
        h256.cred_count = fdi.cred_released[rot_q];
      end
      for (int unsigned k = 0; k < FS && k < SLOTS256; k++) begin
        h256.slot_map[TYPE_BITS*k+:TYPE_BITS] = slot_map[TYPE_BITS*k+:TYPE_BITS];
      end
    end

    always_comb begin
      h68          = '0;
      h68.kind     = kind;
      h68.proto_id = load_data && (arb_idx == CL_STR);
      for (int unsigned k = 0; k < SLOTS68; k++) begin
        h68.slot_map[TYPE_BITS*k+:TYPE_BITS] = slot_map[TYPE_BITS*k+:TYPE_BITS];
      end
    end

    // The layout select of the whole flit, from the format's own copy.
    logic lay256_dp;
    assign lay256_dp = HAS256 && (fmt_q[CpDp] != FMT_68);

    always_comb begin
      flit_d = '0;
      if (lay256_dp) begin
        flit_d[H256_BITS-1:0] = h256;
        for (int unsigned k = 0; k < FS; k++) begin
          flit_d[H256_BITS+SB*k+:SB] = body[k];
        end
      end else begin
        flit_d[H68_BITS-1:0] = h68;
        for (int unsigned k = 0; k < SLOTS68; k++) begin
          flit_d[H68_BITS+SB*k+:SB] = body[k];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || link_reset_i) begin
        valid_q <= 1'b0;
        data_q  <= 1'b0;
      end else if (out_free) begin
        valid_q <= load;
        data_q  <= load_data;
      end
    end

    // The flit register: a datapath register with a load enable (a gated clock in synthesis),
    // so the late load reaches one clock gate instead of every bit's multiplexer.
    dnb_tech_reg_en #(
        .WIDTH(FLIT_BITS)
    ) u_flit_reg (
        .clk_i(clk_i),
        .en_i (load),
        .d_i  (flit_d),
        .q_o  (flit_q)
    );

    assign out_free    = !out.valid || out.ready;
    assign alloc_valid = load_data;
    assign build_dst   = '0;
    assign data_held   = data_q;
    assign dst_sum[DST_MM]  = avail[CL_REQ] + avail[CL_RSP];
    assign dst_sum[DST_STR] = avail[CL_STR];
    // The destination of a DATA flit is that of its first class (the grant).
    assign dst_load[DST_MM]  = load_data && (arb_idx != 2'(CL_STR));
    assign dst_load[DST_STR] = load_data && (arb_idx == 2'(CL_STR));

    assign out.valid  = valid_q;
    assign out.flit   = flit_q;
    assign out.fmt    = fmt_i;
    assign out.bad    = 1'b0;
    assign out.replay = 1'b0;
  end else begin : g_narrow
    // ---------------------------------------------------------------------------------------
    // The flit spans several RDI chunks: whole items per class, the flit filled over cycles
    // ---------------------------------------------------------------------------------------
    logic start_ok;

    // Lead slots above the class's count are never used (asserted on the FDI) and not stored.
    dnb_flit_fill #(
        .CFG(CFG)
    ) u_fill (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .flush_i          (link_reset_i),
        .item_valid_i     (item_acc),
        .item_hdr_i       (fdi.tx_hdr),
        .item_data_i      (fdi.tx_data),
        .item_lead_count_i(fdi.tx_lead_count),
        .item_lead_i      (fdi.tx_lead),
        .ready_o          (buf_ready),
        .occ_o            (occ),
        .start_ok_o       (start_ok),
        .start_data_i     (load_data),
        .start_cls_i      (arb_idx),
        .start_ctrl_i     (load_ctrl),
        .start_idle_i     (load && !load_data && !load_ctrl),
        .ctrl_slot_i      (ctrl_slot),
        .dst_go_i         (dst_go),
        .out              (out),
        .fmt_i            (fmt_i),
        .close_dst_o      (dst_load),
        .build_dst_o      (build_dst),
        .data_o           (data_held),
        .move_cnt_o       (cnt),
        .move_mine_o      (mine)
    );

    // A flit starts when the flit register is empty or its flit is taken; the slots the
    // flit can take are the registered counts (an item accepted now is counted next cycle).
    assign out_free         = start_ok;
    assign alloc_valid      = (cnt != '0);
    assign dst_sum[DST_MM]  = occ[CL_REQ] + occ[CL_RSP];
    assign dst_sum[DST_STR] = occ[CL_STR];
  end

  // IDLE and CTRL flits do not count: with IDLE fill on, an IDLE flit is always waiting, and
  // the power-management drain only needs every DATA flit handed to the retry transmitter.
  assign idle_o = !any_buffered && !data_held;

endmodule
