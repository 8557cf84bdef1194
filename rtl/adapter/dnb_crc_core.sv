// dnb_crc_core: combinational CRC of DATA_BYTES bytes, split into two stages for pipelining.
//
// Function: CRC computed MSB first over the bytes in order (byte 0 first, bit 7 of each byte
//   first), initial value all ones, no reflection, no final inversion (formats section, CRC).
//   The CRC is linear: crc = (XOR of the contributions of the data bits that are one) ^ the
//   CRC of all-zero data from the all-ones initial value. A constant function computes the
//   contribution of every data bit from POLY at elaboration; the all-ones initial value is the
//   constant term InitTerm.
//   Stage 1 (data_i -> partial_o): one partial CRC per SLICE_BITS slice of the data, each bit
//   an XOR of at most SLICE_BITS data bits.
//   Stage 2 (partial_i -> crc_o): XOR of the NumSlices partials and InitTerm.
// Latency: none; both stages are combinational. The user registers partial_o and feeds the
//   register to partial_i, so that no stage holds more than one XOR tree of SLICE_BITS inputs.
// Handshakes: none.
module dnb_crc_core #(
    parameter  int unsigned                CRC_BITS   = 32,
    parameter  logic        [CRC_BITS-1:0] POLY       = '0,
    parameter  int unsigned                DATA_BYTES = 252,
    parameter  int unsigned                SLICE_BITS = 128,
    localparam int unsigned                DataBits   = 8 * DATA_BYTES,
    localparam int unsigned                NumSlices  = (DataBits + SLICE_BITS - 1) / SLICE_BITS
) (
    // Stage 1: data to per-slice partial CRCs
    input  logic [ DataBits-1:0]               data_i,
    output logic [NumSlices-1:0][CRC_BITS-1:0] partial_o,
    // Stage 2: registered partial CRCs to the CRC
    input  logic [NumSlices-1:0][CRC_BITS-1:0] partial_i,
    output logic [ CRC_BITS-1:0]               crc_o
);

  if (CRC_BITS < 2) begin : g_chk_crc_bits
    $error("dnb_crc_core: CRC_BITS must be at least 2");
  end
  if (POLY[0] != 1'b1) begin : g_chk_poly
    $error("dnb_crc_core: POLY must have its x^0 term set");
  end
  if (DATA_BYTES < 1) begin : g_chk_data_bytes
    $error("dnb_crc_core: DATA_BYTES must be at least 1");
  end
  if (SLICE_BITS < 8 || (SLICE_BITS % 8) != 0) begin : g_chk_slice_bits
    $error("dnb_crc_core: SLICE_BITS must be a non-zero multiple of 8");
  end

  // One step of the bit-serial CRC with a zero data bit.
  function automatic logic [CRC_BITS-1:0] step_zero(logic [CRC_BITS-1:0] crc);
    return crc[CRC_BITS-1] ? ((crc << 1) ^ POLY) : (crc << 1);
  endfunction

  // Contribution of the data bits of one slice (vector bits lo .. lo+w-1, whole bytes):
  // entry [v*CRC_BITS +: CRC_BITS] is the CRC change caused by vector bit lo+v. A one in
  // processing position k (k = 0 first; bit 7 - k mod 8 of byte k / 8) followed by
  // DataBits-1-k zero bits leaves POLY stepped DataBits-1-k times, so the columns are built
  // from the slice's last processed bit back to its first.
  function automatic logic [SLICE_BITS*CRC_BITS-1:0] slice_columns(int unsigned lo, int unsigned w);
    logic        [SLICE_BITS*CRC_BITS-1:0] cols;
    logic        [           CRC_BITS-1:0] column;
    int unsigned                           vec_bit;
    // Cleared entry by entry: the whole vector is wider than a literal fill should be.
    for (int unsigned v = 0; v < SLICE_BITS; v++) begin
      cols[v*CRC_BITS+:CRC_BITS] = '0;
    end
    column = POLY;
    for (int unsigned n = 0; n < DataBits - (lo + w); n++) begin
      column = step_zero(column);
    end
    for (int k = int'(lo + w) - 1; k >= int'(lo); k--) begin
      vec_bit = 8 * (k / 8) + 7 - (k % 8) - lo;
      cols[vec_bit*CRC_BITS+:CRC_BITS] = column;
      column = step_zero(column);
    end
    return cols;
  endfunction

  // Data bits of a slice that flip CRC bit j.
  function automatic logic [SLICE_BITS-1:0] slice_mask(logic [SLICE_BITS*CRC_BITS-1:0] cols,
                                                       int unsigned j);
    logic [SLICE_BITS-1:0] mask;
    for (int unsigned v = 0; v < SLICE_BITS; v++) begin
      mask[v] = cols[v*CRC_BITS+j];
    end
    return mask;
  endfunction

  // CRC of DataBits zero bits from the all-ones initial value.
  function automatic logic [CRC_BITS-1:0] init_term();
    logic [CRC_BITS-1:0] crc;
    crc = '1;
    for (int unsigned k = 0; k < DataBits; k++) begin
      crc = step_zero(crc);
    end
    return crc;
  endfunction

  localparam logic [CRC_BITS-1:0] InitTerm = init_term();

  // Stage 1: each partial bit is the parity of the slice's data bits selected by the matrix.
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    localparam int unsigned SliceLo = s * SLICE_BITS;
    localparam int unsigned SliceW =
        (DataBits - SliceLo < SLICE_BITS) ? DataBits - SliceLo : SLICE_BITS;
    localparam logic [SLICE_BITS*CRC_BITS-1:0] Columns = slice_columns(SliceLo, SliceW);

    for (genvar j = 0; j < CRC_BITS; j++) begin : g_bit
      localparam logic [SLICE_BITS-1:0] Mask = slice_mask(Columns, j);

      assign partial_o[s][j] = ^(data_i[SliceLo+:SliceW] & Mask[SliceW-1:0]);
    end
  end

  // Stage 2: XOR of the partials and the constant term of the initial value.
  always_comb begin
    crc_o = InitTerm;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      crc_o = crc_o ^ partial_i[s];
    end
  end

endmodule
