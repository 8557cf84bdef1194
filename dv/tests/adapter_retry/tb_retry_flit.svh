// Field access and construction of flits for the retry engine test, from the flit formats of
// the specification: 256-byte header (kind [1:0], stack_id [2], proto_id [3], seq [11:4],
// ack_kind [13:12], ack_seq [21:14], cred_class [23:22], cred_count [35:24], slot_map [80:36],
// slots from bit 96), 68-byte header (kind [1:0], stack_id [2], proto_id [3], slot_map [15:4],
// slots from bit 16), CTRL slot 0 (ack valid [0], nak [1], replay start [2], ack/nak sequence
// [15:8], replay start sequence [23:16], credits valid [24], REQ/RSP/STREAM counts [36:25],
// [48:37], [60:49]). Raw uses the 256-byte layout when the datapath is 256 bytes wide, else the
// 68-byte layout.
class tb_retry_flit;
  typedef tb_crc_model::flit_t flit_t;

  // Layout of a format: 1 for the 256-byte layout.
  static function bit wide(dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    return fmt == dnb_pkg::FMT_256 || (fmt == dnb_pkg::FMT_RAW && raw_bytes == 256);
  endfunction

  static function int unsigned nbytes(dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    return wide(fmt, raw_bytes) ? 256 : 68;
  endfunction

  static function int unsigned slot_base(dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    return wide(fmt, raw_bytes) ? 96 : 16;
  endfunction

  static function int unsigned num_slots(dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    return wide(fmt, raw_bytes) ? 15 : 4;
  endfunction

  static function logic [1:0] kind(flit_t f);
    return f[1:0];
  endfunction

  static function logic [7:0] seq(flit_t f);
    return f[11:4];
  endfunction

  static function logic [1:0] ack_kind(flit_t f);
    return f[13:12];
  endfunction

  static function logic [7:0] ack_seq(flit_t f);
    return f[21:14];
  endfunction

  static function logic [127:0] slot(flit_t f, dnb_pkg::fmt_e fmt, int unsigned raw_bytes,
                                     int unsigned i);
    return f[slot_base(fmt, raw_bytes)+128*i+:128];
  endfunction

  static function dnb_pkg::ctrl_slot_t ctrl(flit_t f, dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    return dnb_pkg::ctrl_slot_t'(slot(f, fmt, raw_bytes, 0));
  endfunction

  // Credit triple of a CTRL slot as one value {STREAM, RSP, REQ}.
  static function logic [35:0] creds(dnb_pkg::ctrl_slot_t c);
    return {c.cred_str, c.cred_rsp, c.cred_req};
  endfunction

  // Mask of the bits that identify a DATA flit's content end to end: everything the packer
  // wrote, without the fields the retry transmitter owns (sequence number, ack fields, CRC) and
  // without the 256-byte header's credit count, which may be refreshed to a newer count on the
  // way (a replayed flit must not carry a count older than one already sent; checked apart).
  static function flit_t payload_mask(dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    flit_t m;
    m = '0;
    case (fmt)
      dnb_pkg::FMT_256: begin
        m[8*dnb_pkg::CRC256_BYTE-1:0] = '1;
        m[21:4] = '0;
        m[35:24] = '0;
      end
      dnb_pkg::FMT_68: m[8*dnb_pkg::CRC68_BYTE-1:0] = '1;
      default: begin
        for (int unsigned b = 0; b < nbytes(fmt, raw_bytes); b++) m[8*b+:8] = 8'hFF;
      end
    endcase
    return m;
  endfunction

  // A DATA flit as the packer presents it, for one destination (formats section, destinations):
  // AXI4 memory-mapped (stack_id 0, proto_id 0) with slot types REQ and RSP, or AXI4-Stream
  // (stack_id 0, proto_id 1) with the STREAM types; random slot map of those types (slots after
  // slot 0 sometimes empty, all-zero) and random slots; in the 256-byte header a random credit
  // class with its count from cred3 ({STREAM, RSP, REQ}; class 3: none, count zero); sequence
  // and ack fields and CRC bytes zero. id is written into the first 32 bits of slot 0 to name
  // the flit in messages.
  static function flit_t make_data(dnb_pkg::fmt_e fmt, int unsigned raw_bytes, int unsigned id,
                                   logic [35:0] cred3);
    logic        [1:0] cls;
    logic        [2:0] st;
    bit                stream;
    flit_t             f;
    int unsigned       base;
    f = '0;
    base = slot_base(fmt, raw_bytes);
    f[1:0] = dnb_pkg::FK_DATA;
    stream = ($urandom_range(2, 0) == 0);
    f[3] = stream;  // proto_id; stack_id (bit 2) 0
    for (int unsigned i = 0; i < num_slots(fmt, raw_bytes); i++) begin
      st = stream ? 3'($urandom_range(6, 5)) : 3'($urandom_range(4, 1));
      if (i != 0 && $urandom_range(7, 0) == 0) st = 3'd0;
      if (wide(fmt, raw_bytes)) f[36+3*i+:3] = st;
      else f[4+3*i+:3] = st;
      if (st != 3'd0) begin
        for (int unsigned w = 0; w < 4; w++) f[base+128*i+32*w+:32] = $urandom;
      end
    end
    if (wide(fmt, raw_bytes)) begin
      cls = 2'($urandom_range(3, 0));
      f[23:22] = cls;
      f[35:24] = (cls == dnb_pkg::CL_NONE) ? 12'd0 : cred3[12*cls+:12];
    end
    f[base+:32] = id;
    return f;
  endfunction

  // A CTRL flit as the packer presents it: credits only.
  static function flit_t make_ctrl(dnb_pkg::fmt_e fmt, int unsigned raw_bytes, logic [35:0] cred3);
    flit_t               f;
    dnb_pkg::ctrl_slot_t c;
    f = '0;
    c = '0;
    f[1:0] = dnb_pkg::FK_CTRL;
    if (wide(fmt, raw_bytes)) f[23:22] = dnb_pkg::CL_NONE;
    c.cred_valid = 1'b1;
    {c.cred_str, c.cred_rsp, c.cred_req} = cred3;
    f[slot_base(fmt, raw_bytes)+:128] = c;
    return f;
  endfunction

  // Identifier of a DATA flit made by make_data.
  static function int unsigned id(flit_t f, dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    return f[slot_base(fmt, raw_bytes)+:32];
  endfunction

  // 1 when the flit carries an acknowledgement (header or CTRL slot).
  static function bit carries_ack(flit_t f, dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    dnb_pkg::ctrl_slot_t c;
    if (fmt == dnb_pkg::FMT_RAW) return 1'b0;
    if (fmt == dnb_pkg::FMT_256 && f[13:12] inside {dnb_pkg::ACK_ACK, dnb_pkg::ACK_NAK}) begin
      return 1'b1;
    end
    if (kind(f) != dnb_pkg::FK_CTRL) return 1'b0;
    c = ctrl(f, fmt, raw_bytes);
    return c.ack_valid || c.nak;
  endfunction
endclass
