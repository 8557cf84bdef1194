// dnb_crc_gen: pipelined CRC generator of the adapter's transmit path.
//
// Function: fills the CRC bytes of each flit for its format (in.fmt): CRC-32C of bytes 0..251
//   into bytes 252..255 (256-byte format), CRC-16 of bytes 0..65 into bytes 66..67 (68-byte
//   format, in the low 68 bytes); Raw flits pass unchanged. With seq_en_i the sequence number
//   seq_i is covered too: the CRC field is CRC(bytes) ^ SEQ_TERM(seq_i) (formats section). The
//   CRC result is stored little endian (bit 0 of the CRC in bit 0 of the first CRC byte).
// Pipeline: stage 1 registers the flit, one partial CRC per 128-bit slice and the sequence
//   term; stage 2 XORs the partials and the term and inserts the CRC into the output register.
//   bad and replay pass through.
// Latency: 2 cycles from in to out; one flit per cycle.
// Handshakes: valid/ready on both sides. in.ready is high when stage 1 is empty or moves on
//   this cycle (a combinational path from out.ready); out holds valid and flit until ready.
//   seq_i and seq_en_i are side inputs of in, sampled with it (default 0: no sequence number).
// Reset: synchronous; both stages empty. The data registers are not reset.
module dnb_crc_gen #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // Clock and reset
    input logic                                       clk_i,
    input logic                                       rst_ni,
    // Flits without CRC, and the sequence number a DATA flit's CRC covers
          dnb_flit_if.dst                             in,
    input logic           [dnb_cfg_pkg::SEQ_BITS-1:0] seq_i = '0,
    input logic                                       seq_en_i = 1'b0,
    // Flits with CRC
          dnb_flit_if.src                             out
);
  import dnb_pkg::*;

  localparam int unsigned FlitBytes = dnb_cfg_pkg::flit_max_bytes(CFG);
  localparam int unsigned FlitBits = 8 * FlitBytes;
  localparam bit Has256 = dnb_cfg_pkg::fmt256_supported(CFG);
  localparam int unsigned SliceBits = dnb_cfg_pkg::SLOT_BITS;
  localparam int unsigned Crc16Bits = CRC16_BITS;
  localparam int unsigned Crc32Bits = CRC32_BITS;
  localparam int unsigned SeqBits = dnb_cfg_pkg::SEQ_BITS;
  localparam int unsigned Slices68 = (8 * CRC68_BYTE + SliceBits - 1) / SliceBits;

  if (FlitBytes != FLIT256_BYTES && FlitBytes != FLIT68_BYTES) begin : g_chk_flit
    $error("dnb_crc_gen: the widest flit must be 256 or 68 bytes");
  end

  // Stage 1 and output registers.
  logic                s1_valid_q;
  logic [FlitBits-1:0] s1_flit_q;
  fmt_e                s1_fmt_q;
  logic                s1_bad_q;
  logic                s1_replay_q;
  logic                out_valid_q;
  logic [FlitBits-1:0] out_flit_q;
  fmt_e                out_fmt_q;
  logic                out_bad_q;
  logic                out_replay_q;
  logic [FlitBits-1:0] crc_flit;
  logic                out_free;
  logic                s1_move;
  logic                in_load;

  assign out_free = !out_valid_q || out.ready;
  assign s1_move  = s1_valid_q && out_free;
  assign in.ready = !s1_valid_q || out_free;
  assign in_load  = in.valid && in.ready;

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

  // Sequence term, zero for a flit without sequence number: an XOR of at most SEQ_BITS
  // constant columns per CRC bit.
  localparam logic [SeqBits-1:0][CRC_MAX_BITS-1:0] SeqCols16 = crc_seq_columns(
      Crc16Bits, CRC_MAX_BITS'(CRC16_POLY), CRC68_BYTE
  );

  logic [  SeqBits-1:0] seq_cov;
  logic [Crc16Bits-1:0] term16;
  logic [Crc16Bits-1:0] term16_q;

  assign seq_cov = seq_en_i ? seq_i : '0;
  assign term16  = Crc16Bits'(crc_seq_term(SeqCols16, seq_cov));

  // Datapath registers with a load enable (a gated clock in synthesis).
  dnb_tech_reg_en #(
      .WIDTH(Slices68 * Crc16Bits + Crc16Bits)
  ) u_part16_reg (
      .clk_i(clk_i),
      .en_i (in_load),
      .d_i  ({part16, term16}),
      .q_o  ({part16_q, term16_q})
  );

  // Stage 2 insertion per format.
  if (Has256) begin : g_crc32
    localparam int unsigned Slices256 = (8 * CRC256_BYTE + SliceBits - 1) / SliceBits;

    logic [Slices256-1:0][Crc32Bits-1:0] part32;
    logic [Slices256-1:0][Crc32Bits-1:0] part32_q;
    logic [Crc32Bits-1:0]                crc32;
    logic [Crc32Bits-1:0]                term32;
    logic [Crc32Bits-1:0]                term32_q;

    localparam logic [SeqBits-1:0][CRC_MAX_BITS-1:0] SeqCols32 = crc_seq_columns(
        Crc32Bits, CRC_MAX_BITS'(CRC32_POLY), CRC256_BYTE
    );

    assign term32 = Crc32Bits'(crc_seq_term(SeqCols32, seq_cov));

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
        .WIDTH(Slices256 * Crc32Bits + Crc32Bits)
    ) u_part32_reg (
        .clk_i(clk_i),
        .en_i (in_load),
        .d_i  ({part32, term32}),
        .q_o  ({part32_q, term32_q})
    );

    always_comb begin
      crc_flit = s1_flit_q;
      unique case (s1_fmt_q)
        FMT_256: crc_flit[8*CRC256_BYTE+:Crc32Bits] = crc32 ^ term32_q;
        FMT_68:  crc_flit[8*CRC68_BYTE+:Crc16Bits] = crc16 ^ term16_q;
        default: crc_flit = s1_flit_q;
      endcase
    end
  end else begin : g_crc16_only
    always_comb begin
      crc_flit = s1_flit_q;
      if (s1_fmt_q == FMT_68) begin
        crc_flit[8*CRC68_BYTE+:Crc16Bits] = crc16 ^ term16_q;
      end
    end
  end

  // Control registers.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (in.ready) begin
      s1_valid_q <= in.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= s1_valid_q;
    end
  end

  // Data registers: enables only (a gated clock in synthesis). The format is held as its
  // encoding and cast back.
  localparam int unsigned FmtBits = $bits(fmt_e);
  localparam int unsigned StageBits = FlitBits + FmtBits + 2;

  logic [FmtBits-1:0] s1_fmt_bits;
  logic [FmtBits-1:0] out_fmt_bits;

  dnb_tech_reg_en #(
      .WIDTH(StageBits)
  ) u_s1_reg (
      .clk_i(clk_i),
      .en_i (in_load),
      .d_i  ({in.flit, FmtBits'(in.fmt), in.bad, in.replay}),
      .q_o  ({s1_flit_q, s1_fmt_bits, s1_bad_q, s1_replay_q})
  );

  assign s1_fmt_q = fmt_e'(s1_fmt_bits);

  dnb_tech_reg_en #(
      .WIDTH(StageBits)
  ) u_out_reg (
      .clk_i(clk_i),
      .en_i (s1_move),
      .d_i  ({crc_flit, FmtBits'(s1_fmt_q), s1_bad_q, s1_replay_q}),
      .q_o  ({out_flit_q, out_fmt_bits, out_bad_q, out_replay_q})
  );

  assign out_fmt_q = fmt_e'(out_fmt_bits);

  assign out.valid  = out_valid_q;
  assign out.flit   = out_flit_q;
  assign out.fmt    = out_fmt_q;
  assign out.bad    = out_bad_q;
  assign out.replay = out_replay_q;

endmodule
