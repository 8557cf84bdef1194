// Bit-serial CRC reference model of the flit formats, written from the CRC section of the
// formats specification: MSB-first over the covered bytes in order (byte 0 first, bit 7 of each
// byte first), initial value all ones, no final inversion, no reflection; per covered bit d:
// fb = crc[msb] ^ d; crc = crc << 1; if (fb) crc ^= POLY. The result is stored little endian
// (CRC register bit 0 in bit 0 of the first CRC byte). 256-byte format: CRC-32C over bytes
// 0..251 in bytes 252..255; 68-byte format: CRC-16 over bytes 0..65 in bytes 66..67; Raw: none.
// Sequence number in the CRC (formats section): the CRC field of a DATA flit with sequence
// number s is CRC(bytes) ^ SEQ_TERM(s), where SEQ_TERM(s) is the register after the same
// bit-serial loop has processed, from an all-zero register, the 8 bits of s (bit 7 first) and
// then 8 * covered bytes zero bits (computed here bit by bit, once per format and number).
// Flits are held in a vector of the widest flit (2,048 bits); byte b is bits [8b+7:8b].
// Polynomials, covered bytes and flit sizes are the formats section's (dnb_spec_consts_pkg),
// not the design's package.
class tb_crc_model;
  localparam int unsigned MAX_BITS = 2048;
  typedef logic [MAX_BITS-1:0] flit_t;

  // Bytes of one flit of the format; Raw uses the configuration's layout (raw_bytes).
  static function int unsigned flit_bytes(dnb_pkg::fmt_e fmt, int unsigned raw_bytes);
    case (fmt)
      dnb_pkg::FMT_256: return 256;
      dnb_pkg::FMT_68:  return 68;
      default:          return raw_bytes;
    endcase
  endfunction

  // Covered bytes, which are also the index of the first CRC byte; 0 in Raw.
  static function int unsigned covered_bytes(dnb_pkg::fmt_e fmt);
    case (fmt)
      dnb_pkg::FMT_256: return dnb_spec_consts_pkg::SPEC_CRC256_BYTE;
      dnb_pkg::FMT_68:  return dnb_spec_consts_pkg::SPEC_CRC68_BYTE;
      default:          return 0;
    endcase
  endfunction

  static function int unsigned crc_bits(dnb_pkg::fmt_e fmt);
    case (fmt)
      dnb_pkg::FMT_256: return 32;
      dnb_pkg::FMT_68:  return 16;
      default:          return 0;
    endcase
  endfunction

  // CRC of width w (16 or 32) with polynomial poly over bytes 0..nbytes-1 of f, bit serial.
  static function logic [31:0] compute_poly(flit_t f, int unsigned nbytes, int unsigned w,
                                            logic [31:0] poly);
    logic [31:0] crc;
    logic [31:0] mask;
    logic        fb;
    mask = (w == 32) ? 32'hFFFF_FFFF : 32'h0000_FFFF;
    crc  = mask;
    for (int unsigned b = 0; b < nbytes; b++) begin
      for (int i = 7; i >= 0; i--) begin
        fb  = crc[w-1] ^ f[8*b+i];
        crc = (crc << 1) & mask;
        if (fb) crc = crc ^ poly;
      end
    end
    return crc;
  endfunction

  // The CRC of the covered bytes of f in the format's polynomial.
  static function logic [31:0] compute(flit_t f, dnb_pkg::fmt_e fmt);
    if (crc_bits(fmt) == 32)
      return compute_poly(f, covered_bytes(fmt), 32, dnb_spec_consts_pkg::SPEC_CRC32_POLY);
    if (crc_bits(fmt) == 16) begin
      return
          compute_poly(f, covered_bytes(fmt), 16, {16'h0000, dnb_spec_consts_pkg::SPEC_CRC16_POLY});
    end
    return '0;
  endfunction

  // SEQ_TERM(s) of the format, bit serial from its definition; 0 in Raw.
  static logic [31:0] seq_tbl[2][256];
  static bit seq_tbl_ok[2][256];

  static function logic [31:0] seq_term(dnb_pkg::fmt_e fmt, logic [7:0] s);
    logic        [31:0] crc;
    logic        [31:0] mask;
    logic        [31:0] poly;
    logic               fb;
    int unsigned        w;
    int unsigned        t;
    w = crc_bits(fmt);
    if (w == 0) return '0;
    t = (w == 32) ? 1 : 0;
    if (seq_tbl_ok[t][s]) return seq_tbl[t][s];
    mask = (w == 32) ? 32'hFFFF_FFFF : 32'h0000_FFFF;
    poly = (w == 32) ? dnb_spec_consts_pkg::SPEC_CRC32_POLY :
        {16'h0000, dnb_spec_consts_pkg::SPEC_CRC16_POLY};
    crc = '0;
    for (int i = 7; i >= 0; i--) begin
      fb  = crc[w-1] ^ s[i];
      crc = (crc << 1) & mask;
      if (fb) crc = crc ^ poly;
    end
    for (int unsigned k = 0; k < 8 * covered_bytes(fmt); k++) begin
      fb  = crc[w-1];
      crc = (crc << 1) & mask;
      if (fb) crc = crc ^ poly;
    end
    seq_tbl[t][s] = crc;
    seq_tbl_ok[t][s] = 1'b1;
    return crc;
  endfunction

  // The CRC field a DATA flit with sequence number s carries.
  static function logic [31:0] compute_seq(flit_t f, dnb_pkg::fmt_e fmt, logic [7:0] s);
    return compute(f, fmt) ^ seq_term(fmt, s);
  endfunction

  // Computed CRC XOR received field: zero for a good flit without sequence number,
  // SEQ_TERM(s) for a good DATA flit with number s.
  static function logic [31:0] syndrome(flit_t f, dnb_pkg::fmt_e fmt);
    return compute(f, fmt) ^ field(f, fmt);
  endfunction

  // The received CRC field of f.
  static function logic [31:0] field(flit_t f, dnb_pkg::fmt_e fmt);
    logic [31:0] v;
    v = '0;
    for (int unsigned k = 0; k < crc_bits(fmt); k++) v[k] = f[8*covered_bytes(fmt)+k];
    return v;
  endfunction

  // f with its CRC bytes set from the covered bytes (Raw: unchanged).
  static function flit_t fill(flit_t f, dnb_pkg::fmt_e fmt);
    logic  [31:0] c;
    flit_t        r;
    r = f;
    c = compute(f, fmt);
    for (int unsigned k = 0; k < crc_bits(fmt); k++) r[8*covered_bytes(fmt)+k] = c[k];
    return r;
  endfunction

  // f with its CRC bytes set for a DATA flit with sequence number s (Raw: unchanged).
  static function flit_t fill_seq(flit_t f, dnb_pkg::fmt_e fmt, logic [7:0] s);
    logic  [31:0] c;
    flit_t        r;
    r = f;
    c = compute_seq(f, fmt, s);
    for (int unsigned k = 0; k < crc_bits(fmt); k++) r[8*covered_bytes(fmt)+k] = c[k];
    return r;
  endfunction

  // 1 when the CRC field of a DATA flit matches its covered bytes and sequence number s.
  static function bit good_seq(flit_t f, dnb_pkg::fmt_e fmt, logic [7:0] s);
    if (crc_bits(fmt) == 0) return 1'b1;
    return compute_seq(f, fmt, s) == field(f, fmt);
  endfunction

  // 1 when the CRC field matches the covered bytes (always 1 in Raw).
  static function bit good(flit_t f, dnb_pkg::fmt_e fmt);
    if (crc_bits(fmt) == 0) return 1'b1;
    return compute(f, fmt) == field(f, fmt);
  endfunction

  // Flit bit index of the p-th bit in transmission order (byte 0 first, bit 7 first).
  static function int unsigned serial_bit(int unsigned p);
    return 8 * (p / 8) + (7 - (p % 8));
  endfunction
endclass
