// dnb_crc_check: CRC syndrome of received flits, pipelined with the retry receiver.
//
// Function: recomputes the CRC of each flit for its format (in.fmt) and XORs it with the
//   received CRC bytes: CRC-32C of bytes 0..251 with bytes 252..255 (256-byte format), CRC-16
//   of bytes 0..65 with bytes 66..67 (68-byte format), into out.syndrome (zero-extended; zero
//   in Raw). The syndrome of a good flit is zero without sequence number and SEQ_TERM(seq) for
//   a DATA flit: the retry receiver compares it with the term of the number it expects.
//   out.frame_bad is the RX gearbox's framing mark. The verdict is the retry receiver's (the
//   syndrome against its sequence term), so out.bad is not computed here and is 0. Raw flits
//   have neither syndrome nor framing mark.
// Pipeline: stage 1 registers the flit, its format and one partial CRC per 512-bit slice
//   (an XOR tree of at most 512 inputs per bit); out presents that register. Stage 2 (XOR of
//   the 4 partials and the received field) is combinational into out.syndrome in the same
//   cycle, for the retry receiver's decision.
// Latency: 1 cycle from in to out.valid/flit; syndrome in that cycle. One flit per
//   cycle.
// Handshakes: receive side, no backpressure: in.ready is tied high and out.ready is ignored.
// Reset: synchronous; stage 1 empty. The data registers are not reset.
module dnb_crc_check #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset
    input logic               clk_i,
    input logic               rst_ni,
    // Flits from the RX gearbox
          dnb_flit_if.dst     in,
    // Flits with the check result, to the retry receiver
          dnb_flit_if.chk_src out
);
  import dnb_pkg::*;

  localparam int unsigned FlitBytes = dnb_cfg_pkg::flit_max_bytes(CFG);
  localparam int unsigned FlitBits = 8 * FlitBytes;
  localparam bit Has256 = dnb_cfg_pkg::fmt256_supported(CFG);
  // Stage 1 reduces 512-bit slices (four partials for the 256-byte flit, two for the 68-byte
  // one), so that stage 2 (XOR of the partials, the 32-bit compare) leaves time in its cycle
  // for the retry receiver's decision and the unpacker's output enables that follow it.
  localparam int unsigned SliceBits = 4 * dnb_cfg_pkg::SLOT_BITS;
  localparam int unsigned Crc16Bits = CRC16_BITS;
  localparam int unsigned Crc32Bits = CRC32_BITS;
  localparam int unsigned Slices68 = (8 * CRC68_BYTE + SliceBits - 1) / SliceBits;

  if (FlitBytes != FLIT256_BYTES && FlitBytes != FLIT68_BYTES) begin : g_chk_flit
    $error("dnb_crc_check: the widest flit must be 256 or 68 bytes");
  end

  logic                    s1_valid_q;
  logic [    FlitBits-1:0] s1_flit_q;
  fmt_e                    s1_fmt_q;
  logic                    s1_bad_q;
  logic                    in_load;
  logic [CRC_MAX_BITS-1:0] syndrome;

  // Receive side: the retry receiver never stalls; out.ready is not used (lint waiver).
  assign in.ready = 1'b1;
  assign in_load  = in.valid;

  // CRC-16 over the 68-byte layout: present in every configuration.
  logic [ Slices68-1:0][Crc16Bits-1:0] part16;
  logic [ Slices68-1:0][Crc16Bits-1:0] part16_q;
  logic [Crc16Bits-1:0]                crc16;

  dnb_crc_core #(
      .CRC_BITS  (Crc16Bits),
      .POLY      (CRC16_POLY),
      .DATA_BYTES(CRC68_BYTE),
      .SLICE_BITS(SliceBits)
  ) u_core16 (
      .data_i   (in.flit[8*CRC68_BYTE-1:0]),
      .partial_o(part16),
      .partial_i(part16_q),
      .crc_o    (crc16)
  );

  // Datapath registers with a load enable (a gated clock in synthesis).
  dnb_tech_reg_en #(
      .WIDTH(Slices68 * Crc16Bits)
  ) u_part16_reg (
      .clk_i(clk_i),
      .en_i (in_load),
      .d_i  (part16),
      .q_o  (part16_q)
  );

  logic [Crc16Bits-1:0] syn16;
  assign syn16 = crc16 ^ s1_flit_q[8*CRC68_BYTE+:Crc16Bits];

  if (Has256) begin : g_crc32
    localparam int unsigned Slices256 = (8 * CRC256_BYTE + SliceBits - 1) / SliceBits;

    logic [Slices256-1:0][Crc32Bits-1:0] part32;
    logic [Slices256-1:0][Crc32Bits-1:0] part32_q;
    logic [Crc32Bits-1:0]                crc32;
    logic [Crc32Bits-1:0]                syn32;

    dnb_crc_core #(
        .CRC_BITS  (Crc32Bits),
        .POLY      (CRC32_POLY),
        .DATA_BYTES(CRC256_BYTE),
        .SLICE_BITS(SliceBits)
    ) u_core32 (
        .data_i   (in.flit[8*CRC256_BYTE-1:0]),
        .partial_o(part32),
        .partial_i(part32_q),
        .crc_o    (crc32)
    );

    dnb_tech_reg_en #(
        .WIDTH(Slices256 * Crc32Bits)
    ) u_part32_reg (
        .clk_i(clk_i),
        .en_i (in_load),
        .d_i  (part32),
        .q_o  (part32_q)
    );

    assign syn32 = crc32 ^ s1_flit_q[8*CRC256_BYTE+:Crc32Bits];

    always_comb begin
      unique case (s1_fmt_q)
        FMT_256: syndrome = CRC_MAX_BITS'(syn32);
        FMT_68:  syndrome = CRC_MAX_BITS'(syn16);
        default: syndrome = '0;
      endcase
    end
  end else begin : g_crc16_only
    // A 256-byte flit cannot occur here; it is reported bad if the format field says so.
    always_comb begin
      unique case (s1_fmt_q)
        FMT_68:  syndrome = CRC_MAX_BITS'(syn16);
        FMT_256: syndrome = '1;
        default: syndrome = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in.valid;
    end
  end

  // The format is held as its encoding and cast back.
  localparam int unsigned FmtBits = $bits(fmt_e);

  logic [FmtBits-1:0] s1_fmt_bits;

  dnb_tech_reg_en #(
      .WIDTH(FlitBits + FmtBits + 1)
  ) u_s1_reg (
      .clk_i(clk_i),
      .en_i (in_load),
      .d_i  ({in.flit, FmtBits'(in.fmt), in.bad}),
      .q_o  ({s1_flit_q, s1_fmt_bits, s1_bad_q})
  );

  assign s1_fmt_q      = fmt_e'(s1_fmt_bits);

  assign out.valid     = s1_valid_q;
  assign out.flit      = s1_flit_q;
  assign out.fmt       = s1_fmt_q;
  assign out.replay    = 1'b0;
  assign out.frame_bad = (s1_fmt_q != FMT_RAW) && s1_bad_q;
  assign out.syndrome  = syndrome;
  assign out.bad       = 1'b0;

endmodule
