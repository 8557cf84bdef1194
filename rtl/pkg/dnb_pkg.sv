// dnb_pkg: named encodings, fields and message layouts shared by every Danube-D2D unit: flit
// formats and headers, slot types, protocol message slots, the sideband packet and message
// codes, link training and link state encodings, error codes and counters.
// Layouts are fixed by the formats section of the specification and do not depend on the
// configuration; configuration-dependent widths live in dnb_cfg_pkg.
// No logic, no latency.
package dnb_pkg;

  // Flit formats ---------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FMT_RAW = 2'd0,
    FMT_68  = 2'd1,
    FMT_256 = 2'd2
  } fmt_e;

  localparam int unsigned FMT_MASK_RAW = 0;  // bit positions in format masks
  localparam int unsigned FMT_MASK_68 = 1;
  localparam int unsigned FMT_MASK_256 = 2;

  typedef enum logic [1:0] {
    FK_IDLE = 2'd0,
    FK_DATA = 2'd1,
    FK_CTRL = 2'd2,
    FK_PDS  = 2'd3
  } flit_kind_e;

  typedef enum logic [1:0] {
    ACK_NONE = 2'd0,
    ACK_ACK  = 2'd1,
    ACK_NAK  = 2'd2
  } ack_kind_e;

  // Slot types in the slot map.
  typedef enum logic [2:0] {
    ST_EMPTY = 3'd0,
    ST_REQ_H = 3'd1,
    ST_REQ_D = 3'd2,
    ST_RSP_H = 3'd3,
    ST_RSP_D = 3'd4,
    ST_STR_H = 3'd5,
    ST_STR_D = 3'd6,
    ST_RSVD  = 3'd7
  } slot_type_e;

  // Credit and FDI classes.
  localparam int unsigned NUM_CLASSES = 3;
  typedef enum logic [1:0] {
    CL_REQ  = 2'd0,
    CL_RSP  = 2'd1,
    CL_STR  = 2'd2,
    CL_NONE = 2'd3
  } class_e;

  localparam int unsigned FLIT256_BYTES = 256;
  localparam int unsigned FLIT68_BYTES = 68;
  localparam int unsigned H256_BYTES = 12;
  localparam int unsigned H68_BYTES = 2;
  localparam int unsigned SLOTS256 = 15;
  localparam int unsigned SLOTS68 = 4;
  localparam int unsigned CRC256_BYTE = 252;  // first CRC byte of the 256-byte flit
  localparam int unsigned CRC68_BYTE = 66;  // first CRC byte of the 68-byte flit
  localparam logic [15:0] CRC16_POLY = 16'h1021;
  localparam logic [31:0] CRC32_POLY = 32'h1EDC6F41;

  // 256-byte flit header, flit bits [95:0].
  typedef struct packed {
    logic [14:0] rsvd;
    logic [44:0] slot_map;    // slot i type at [3i +: 3]
    logic [11:0] cred_count;  // cumulative freed slots of cred_class, modulo 4096
    logic [1:0]  cred_class;  // class_e; CL_NONE: no credit field
    logic [7:0]  ack_seq;
    logic [1:0]  ack_kind;    // ack_kind_e
    logic [7:0]  seq;
    logic        proto_id;
    logic        stack_id;
    logic [1:0]  kind;        // flit_kind_e
  } h256_t;

  // 68-byte flit header, flit bits [15:0].
  typedef struct packed {
    logic [11:0] slot_map;  // slot i type at [3i +: 3]
    logic        proto_id;
    logic        stack_id;
    logic [1:0]  kind;
  } h68_t;

  // The first 16 bits of every flit hold kind, stack_id and proto_id at the same bits in both
  // layouts (the 68-byte header); kind of either layout from them.
  function automatic flit_kind_e flit_kind(logic [8*H68_BYTES-1:0] head);
    h68_t h;
    h = h68_t'(head);
    return flit_kind_e'(h.kind);
  endfunction

  // Destination of a DATA flit, {stack_id, proto_id}.
  typedef enum logic [1:0] {
    DST_AXI_MM  = 2'b00,  // AXI4 memory-mapped: REQ and RSP classes
    DST_AXI_STR = 2'b01,  // AXI4-Stream: STREAM class
    DST_MGMT    = 2'b10,  // management stack, reserved for the next release (not enabled)
    DST_RSVD    = 2'b11   // reserved (not enabled)
  } dst_e;

  function automatic dst_e flit_dst(logic [8*H68_BYTES-1:0] head);
    h68_t h;
    h = h68_t'(head);
    return dst_e'({h.stack_id, h.proto_id});
  endfunction

  // Framing on the raw boundary: flits start on 4-byte granules; a PDS is this granule followed
  // by zero granules to the end of the chunk.
  localparam int unsigned GRANULE_BITS = 32;
  localparam logic [GRANULE_BITS-1:0] PDS_GRANULE = GRANULE_BITS'(FK_PDS);

  // Widest CRC of any format (the CRC checker's syndrome width).
  localparam int unsigned CRC_MAX_BITS = 32;
  localparam int unsigned CRC16_BITS = 16;
  localparam int unsigned CRC32_BITS = 32;

  // Sequence number in the CRC (SEQ_TERM, formats section): the CRC register after the
  // bit-serial CRC has processed, from an all-zero register, the sequence number's bits (most
  // significant first) and then 8 * data_bytes zero bits. It is linear in the sequence number:
  // the XOR of one column per set bit. crc_seq_columns gives the columns (in the low crc_bits
  // of each entry), for localparams at elaboration; crc_seq_term XORs the selected ones.
  localparam int unsigned CRC_SEQ_BITS = dnb_cfg_pkg::SEQ_BITS;

  function automatic logic [CRC_SEQ_BITS-1:0][CRC_MAX_BITS-1:0] crc_seq_columns(
      int unsigned crc_bits, logic [CRC_MAX_BITS-1:0] poly, int unsigned data_bytes);
    logic [CRC_SEQ_BITS-1:0][CRC_MAX_BITS-1:0] cols;
    logic [CRC_MAX_BITS-1:0]                   c;
    logic [CRC_MAX_BITS-1:0]                   mask;
    mask = (CRC_MAX_BITS'(1) << crc_bits) - CRC_MAX_BITS'(1);
    if (crc_bits == CRC_MAX_BITS) mask = '1;
    // Column of bit b: a one from a zero register gives poly, then one step per later bit
    // (b sequence bits and 8 * data_bytes data bits).
    for (int unsigned b = 0; b < CRC_SEQ_BITS; b++) begin
      c = poly & mask;
      for (int unsigned n = 0; n < b + 8 * data_bytes; n++) begin
        c = c[crc_bits-1] ? (((c << 1) ^ poly) & mask) : ((c << 1) & mask);
      end
      cols[b] = c;
    end
    return cols;
  endfunction

  function automatic logic [CRC_MAX_BITS-1:0] crc_seq_term(
      logic [CRC_SEQ_BITS-1:0][CRC_MAX_BITS-1:0] cols, logic [CRC_SEQ_BITS-1:0] seq);
    logic [CRC_MAX_BITS-1:0] t;
    t = '0;
    for (int unsigned b = 0; b < CRC_SEQ_BITS; b++) begin
      if (seq[b]) t = t ^ cols[b];
    end
    return t;
  endfunction

  // Slot 0 of a CTRL flit.
  typedef struct packed {
    logic [66:0] rsvd_hi;
    logic [11:0] cred_str;
    logic [11:0] cred_rsp;
    logic [11:0] cred_req;
    logic        cred_valid;
    logic [7:0]  replay_seq;    // sequence number of the next DATA flit sent (replay start)
    logic [7:0]  ack_seq;       // last good sequence number, with ack_valid or nak
    logic [4:0]  rsvd_lo;
    logic        replay_start;
    logic        nak;
    logic        ack_valid;
  } ctrl_slot_t;

  // Protocol messages in header slots ------------------------------------------------------------
  typedef enum logic [3:0] {
    MSG_NONE = 4'd0,
    MSG_AW   = 4'd1,
    MSG_AR   = 4'd2,
    MSG_WS   = 4'd3,
    MSG_B    = 4'd4,
    MSG_R    = 4'd5,
    MSG_SH   = 4'd6
  } msg_e;

  typedef struct packed {
    logic [38:0] rsvd;
    logic [3:0]  region;
    logic [3:0]  qos;
    logic [2:0]  prot;
    logic [3:0]  cache;
    logic        lock;
    logic [1:0]  burst;
    logic [2:0]  size;
    logic [7:0]  len;
    logic [47:0] addr;
    logic [7:0]  tag;
    logic [3:0]  msg;
  } slot_ax_t;

  typedef struct packed {
    logic [3:0]   part;  // strobe bits [120*part +: 120]
    logic [119:0] strb;
    logic [3:0]   msg;
  } slot_ws_t;

  typedef struct packed {
    logic [113:0] rsvd;
    logic [1:0]   resp;
    logic [7:0]   tag;
    logic [3:0]   msg;
  } slot_b_t;

  typedef struct packed {
    logic [108:0] rsvd;
    logic [3:0]   beats;  // data beats that follow, 1..8
    logic         last;   // the last of them is the burst's last beat
    logic [1:0]   resp;
    logic [7:0]   tag;
    logic [3:0]   msg;
  } slot_r_t;

  typedef struct packed {
    logic [38:0] rsvd;
    logic [63:0] tuser;       // TUSER of beats 0..7, 8 bits each
    logic [7:0]  last_bytes;  // valid bytes of the last beat minus one
    logic        last;        // the last beat carries TLAST
    logic [3:0]  beats;       // data beats that follow, 1..8
    logic [7:0]  tdest;
    logic [3:0]  msg;
  } slot_sh_t;

  localparam int unsigned MAX_GROUP_BEATS = 8;  // beats per R or SH header at most

  // FDI beat items: header slots that may lead the beat in the same item (one message header
  // and up to two WS slots; interfaces section, FDI).
  localparam int unsigned MAX_LEAD_SLOTS = 3;
  localparam int unsigned LEAD_COUNT_BITS = 2;

  // Slot counts and positions in the flit packer's class buffers (occupancy, available slots,
  // take, place): a buffer's depth plus an item, and two classes' available slots.
  localparam int unsigned SLOT_CNT_BITS = 6;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // Link training state machine ------------------------------------------------------------------
  // The encoding is also the substate index of the training sideband messages.
  typedef enum logic [4:0] {
    LT_RESET        = 5'd0,
    LT_SBINIT       = 5'd1,
    LT_MB_PARAM     = 5'd2,
    LT_MB_CAL       = 5'd3,
    LT_MB_REPAIRCLK = 5'd4,
    LT_MB_REPAIRVAL = 5'd5,
    LT_MB_REVERSAL  = 5'd6,
    LT_MB_REPAIRMB  = 5'd7,
    LT_MT_SPEEDIDLE = 5'd8,
    LT_MT_DESKEW    = 5'd9,
    LT_MT_DATATRAIN = 5'd10,
    LT_MT_LINKSPEED = 5'd11,
    LT_MT_REPAIR    = 5'd12,
    LT_LINKINIT     = 5'd13,
    LT_ACTIVE       = 5'd14,
    LT_RETRAIN      = 5'd15,
    LT_L1           = 5'd16,
    LT_L2           = 5'd17,
    LT_TRAINERROR   = 5'd18
  } ltsm_state_e;

  // Scrambler resynchronization (formats section, scrambler): every SCR_SYNC_WORDS-th data word
  // since LINKINIT carries this valid word (a data word by the majority rule, 2 bits from all
  // ones: its last byte is SCR_SYNC_BYTE, every other byte all ones, so that a receiver with
  // another lane word width sees the same byte stream), and after it both sides reload their
  // LFSRs.
  localparam int unsigned SCR_SYNC_WORDS = 16;
  localparam logic [7:0] SCR_SYNC_BYTE = 8'hE7;

  localparam int unsigned MAX_LANE_WORD_BITS = 32;  // widest lane word (MAX_RATE 3)

  // The sync valid word of a word_bits-bit lane word (8, 16 or 32) in the low word_bits bits.
  function automatic logic [MAX_LANE_WORD_BITS-1:0] vld_sync_word(int unsigned word_bits);
    logic [MAX_LANE_WORD_BITS-1:0] v;
    v = '0;
    for (int unsigned b = 0; b < word_bits / 8; b++) begin
      v[8*b+:8] = (b == word_bits / 8 - 1) ? SCR_SYNC_BYTE : 8'hFF;
    end
    return v;
  endfunction

  // Striping over fewer link modules than the die has (logical PHY section, mixed module
  // counts): log2 of the shares each link module sends one after another. link_modules is the
  // number of link modules minus one; num_modules the die's modules (1, 2 or 4).
  function automatic logic [1:0] phy_fold_log(int unsigned num_modules, logic [1:0] link_modules);
    if ((num_modules == 4) && (link_modules == 2'd0)) begin
      return 2'd2;
    end
    if ((num_modules >= 2) && (32'(link_modules) + 1 < num_modules)) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  // Sideband protocol version of the SBINIT request and response (formats section).
  localparam logic [3:0] LT_SB_VERSION = 4'd1;

  // Training message info fields (formats section, sideband message set), one view per layout.
  typedef struct packed {
    logic [27:0] rsvd;
    logic [3:0]  version;
  } lt_info_version_t;  // SBINIT request and response

  typedef struct packed {
    logic [15:0] rsvd;
    logic [1:0]  word_code;   // lane word bits: 8 << word_code
    logic [7:0]  spares;
    logic        half_only;
    logic        lanes64;
    logic [1:0]  modules_m1;
    logic [1:0]  max_rate;
  } lt_info_param_req_t;  // MB_PARAM request

  typedef struct packed {
    logic [28:0] rsvd;
    logic        half;
    logic [1:0]  rate;
  } lt_info_param_rsp_t;  // MB_PARAM response

  typedef struct packed {
    logic [23:0] rsvd;
    logic [3:0]  failed;      // MB_REVERSAL: lane ID pattern failed per module
    logic [3:0]  per_module;  // clock lock, valid pattern good or reversed, per module
  } lt_info_modules_t;  // MB_REPAIRCLK, MB_REPAIRVAL, MB_REVERSAL responses

  typedef struct packed {
    logic [29:0] rsvd;
    logic [1:0]  rate;
  } lt_info_rate_t;  // MT_SPEEDIDLE request and response

  typedef struct packed {
    logic [30:0] rsvd;
    logic        flag;
  } lt_info_flag_t;  // MT_DESKEW, MT_LINKSPEED, MT_REPAIR, RETRAIN, L1 and L2 single flags

  typedef struct packed {
    logic [15:0] mask_hi;  // lane mask bits [79:64]; bits [63:0] travel in the data
    logic [13:0] rsvd;
    logic [1:0] module_idx;
  } lt_info_mask_t;  // MB_REPAIRMB and MT_DATATRAIN responses

  typedef struct packed {
    logic [23:0] rsvd;
    logic [7:0]  state;
  } lt_info_te_t;  // TRAINERROR message

  // Logical PHY transmit modes and training patterns (formats section, training patterns).
  typedef enum logic [1:0] {
    TXM_OFF     = 2'd0,  // mainband drivers off, all words zero
    TXM_PATTERN = 2'd1,  // training pattern tx_pat on every lane
    TXM_DATA    = 2'd2   // RDI chunks, scrambled and lane mapped
  } phy_tx_mode_e;

  typedef enum logic [2:0] {
    PAT_NONE    = 3'd0,
    PAT_VALID   = 3'd1,
    PAT_LANE_ID = 3'd2,
    PAT_LFSR    = 3'd3,
    PAT_DESKEW  = 3'd4
  } phy_pat_e;

  // Raw boundary (RDI) state requests from the adapter and status from the PHY.
  typedef enum logic [2:0] {
    RDI_REQ_NOP     = 3'd0,
    RDI_REQ_ACTIVE  = 3'd1,
    RDI_REQ_RETRAIN = 3'd2,
    RDI_REQ_L1      = 3'd3,
    RDI_REQ_L2      = 3'd4,
    RDI_REQ_RESET   = 3'd5
  } rdi_req_e;

  typedef enum logic [2:0] {
    RDI_RESET     = 3'd0,
    RDI_TRAINING  = 3'd1,
    RDI_ACTIVE    = 3'd2,
    RDI_RETRAIN   = 3'd3,
    RDI_L1        = 3'd4,
    RDI_L2        = 3'd5,
    RDI_LINKERROR = 3'd6
  } rdi_state_e;

  // Adapter link state manager.
  typedef enum logic [2:0] {
    LS_RESET     = 3'd0,
    LS_PARAM     = 3'd1,  // parameter exchange over the sideband (part of RESET)
    LS_ACTIVE    = 3'd2,
    LS_L1        = 3'd3,
    LS_L2        = 3'd4,
    LS_RETRAIN   = 3'd5,
    LS_LINKERROR = 3'd6
  } lsm_state_e;

  // Sideband ---------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SBC_TRAIN = 2'd0,
    SBC_LINK  = 2'd1,
    SBC_REG   = 2'd2,
    SBC_RSVD  = 2'd3
  } sb_class_e;

  localparam int unsigned SB_WORD_BITS = 32;
  localparam logic [7:0] SB_CHECK_POLY = 8'h07;

  typedef struct packed {
    logic [7:0]  check;
    logic [7:0]  rsvd;
    logic [31:0] info;
    logic [4:0]  tag;
    logic        has_data;
    logic [1:0]  mclass;
    logic [7:0]  opcode;
  } sb_hdr_t;

  // One message in a sideband queue (the packet without its check bits).
  typedef struct packed {
    logic [1:0]  mclass;
    logic [7:0]  opcode;
    logic [4:0]  tag;
    logic [31:0] info;
    logic        has_data;
    logic [63:0] data;
  } sb_msg_t;

  // Training opcodes: {substate index, response bit}.
  function automatic logic [7:0] sb_train_opcode(ltsm_state_e st, logic rsp);
    return {2'b00, st, rsp};
  endfunction

  localparam logic [7:0] LM_PARAM_REQ = 8'h01;
  localparam logic [7:0] LM_PARAM_RSP = 8'h02;
  localparam logic [7:0] LM_ACTIVE_REQ = 8'h03;
  localparam logic [7:0] LM_ACTIVE_RSP = 8'h04;
  localparam logic [7:0] LM_PM_REQ = 8'h05;
  localparam logic [7:0] LM_PM_ACK = 8'h06;
  localparam logic [7:0] LM_PM_NAK = 8'h07;
  localparam logic [7:0] LM_LINKERROR = 8'h08;

  localparam logic [7:0] RR_RD_REQ = 8'h01;
  localparam logic [7:0] RR_WR_REQ = 8'h02;
  localparam logic [7:0] RR_RD_CPL = 8'h03;
  localparam logic [7:0] RR_WR_CPL = 8'h04;

  // Errors and counters ---------------------------------------------------------------------
  // One bit per error code in the error event vectors; the code is the bit index.
  typedef enum logic [3:0] {
    ERR_NONE           = 4'd0,
    ERR_CRC            = 4'd1,   // received flit failed CRC
    ERR_SEQ            = 4'd2,   // received 256B flit had an unexpected sequence number
    ERR_REPLAY_ESC     = 4'd3,   // replays without progress reached CTRL.REPLAY_MAX: retrain
    ERR_LINK_DOWN      = 4'd4,   // link left ACTIVE for RESET or LINKERROR
    ERR_TRAIN_TIMEOUT  = 4'd5,   // a training substate timed out
    ERR_TRAIN_FAIL     = 4'd6,   // no usable width or rate left
    ERR_SB_PACKET      = 4'd7,   // sideband packet check or format error
    ERR_SB_STALE       = 4'd8,   // sideband message for an earlier state, dropped
    ERR_SB_TIMEOUT     = 4'd9,   // remote register access timed out
    ERR_PARAM_MISMATCH = 4'd10,  // partner parameters incompatible
    ERR_PROTO          = 4'd11,  // reserved slot type, stack or protocol ID
    ERR_PM_NAK         = 4'd12,  // partner refused a power-management request
    ERR_AXI_LINKLOSS   = 4'd13,  // AXI requests completed with SLVERR on link loss
    ERR_PHY_LINK       = 4'd14   // receiver lost deskew, clock lock or valid framing in data mode
  } err_code_e;

  localparam int unsigned NUM_ERR = 15;

  // Event counters, one increment bit each.
  typedef enum logic [3:0] {
    CNT_FLIT_TX    = 4'd0,
    CNT_FLIT_RX    = 4'd1,
    CNT_CRC_ERR    = 4'd2,
    CNT_REPLAY     = 4'd3,
    CNT_RETRAIN    = 4'd4,
    CNT_SB_ERR     = 4'd5,
    CNT_PROTO_DROP = 4'd6,
    CNT_SEQ_ERR    = 4'd7
  } cnt_e;

  localparam int unsigned NUM_CNT = 8;

  // Control fields from the register file to the units (link clock domain).
  typedef struct packed {
    logic        link_en;               // train after reset
    logic        retrain_req;           // one-cycle pulse: retrain the link
    logic [1:0]  pm_req;                // one-cycle pulse: 1 enter L1, 2 enter L2
    logic        pm_exit;               // one-cycle pulse: leave L1
    logic        pm_deny;               // refuse PM entry (local and partner requests)
    logic [1:0]  rate_cap;              // highest rate index offered
    logic        half_width_cap;        // offer half width only
    logic [2:0]  fmt_mask;              // formats offered: bit 0 Raw, 1 68B, 2 256B
    logic        idle_fill;             // send idle flits when nothing else is ready
    logic [15:0] arb_weight;            // 4 bits per class: REQ, RSP, STREAM, credit return
    logic [7:0]  partial_flit_timeout;  // cycles a partial flit waits for more slots
    logic [15:0] replay_timeout;        // cycles without ack progress before a replay
    logic [3:0]  replay_max;            // replays without progress before retrain
    logic [7:0]  ack_threshold;         // good flits before an ack must be sent
    logic [15:0] ack_timeout;           // cycles an unsent ack may wait
    logic [15:0] credit_timeout;        // cycles an unsent credit return may wait
    logic [23:0] train_timeout;         // per training substate, in link clock cycles
    logic [23:0] relock_time;           // minimum wait after a rate change
    logic [15:0] resend_period;         // training request repeat period (0: no repeat)
    logic [15:0] pattern_words;         // training pattern length in lane words
    logic [7:0]  pattern_err_max;       // errors per lane tolerated in a pattern check
    logic [15:0] sb_timeout;            // remote register access timeout (link cycles)
    logic [3:0]  tx_eq_preset;          // transmit equalization preset to the front end
    logic [3:0]  rx_eq_preset;          // receive equalization preset to the front end
    logic [7:0]  lane_sel;              // physical lane (module * PHY_LANES + lane) whose
                                        // error counter LANE_ERR shows
  } dnb_ctrl_t;

  // Protocol TX bridge ---------------------------------------------------------------------------
  // AW or AR fields the bridge carries unchanged into the AW and AR header slots (formats
  // section, protocol messages); the address is the slot's 48-bit field, zero-extended.
  typedef struct packed {
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
    logic [3:0]  region;
  } ax_fields_t;

  // What a W burst's implied strobes need (formats section, W strobes): the address bits below
  // the data width (7 at 1,024-bit data, the widest), AxSIZE, AxBURST and AxLEN[3:0] (a WRAP
  // burst has at most 16 transfers).
  localparam int unsigned STRB_ADDR_BITS = 7;
  typedef struct packed {
    logic [STRB_ADDR_BITS-1:0] addr;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic [3:0]                len;
  } w_burst_t;

  // Lead header slots a class's beat items carry at most: REQ an AW header and up to two WS
  // slots, RSP an R header, STREAM an SH header (interfaces section, FDI).
  function automatic int unsigned class_lead_slots(int unsigned c);
    return (c == int'(CL_REQ)) ? MAX_LEAD_SLOTS : 1;
  endfunction

  // The same bound in one configuration: a request beat carries its AW header and its
  // strb_slots WS slots (protocol section, request class), so REQ has 1 + strb_slots (3 at
  // Baseband-DFE, 2 at RF-control); the adapter's slot buffers are sized by it.
  function automatic int unsigned class_lead_slots_cfg(dnb_cfg_pkg::dnb_cfg_t cfg, int unsigned c);
    return (c == int'(CL_REQ)) ? 1 + dnb_cfg_pkg::strb_slots(cfg) : 1;
  endfunction

endpackage
