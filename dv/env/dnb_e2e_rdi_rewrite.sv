// dnb_e2e_rdi_rewrite: rewrites flits on one die's RDI receive side (test bench only), as a
// partner transmitter that writes a wrong header field would send them. At RDI_BYTES = 256
// one 256-byte flit is one chunk. While dnb_e2e_inject_pkg::seq_req[DIE] is above seq_done,
// the next received chunk that is a DATA flit of the 256-byte format whose own CRC checks
// against its seq field (formats section: CRC field = CRC(bytes 0..251) ^ SEQ_TERM(seq)) is
// given the seq field seq ^ SEQ_XOR and the CRC field CRC(new bytes) ^ SEQ_TERM(seq): its CRC
// passes against the receiver's count, its seq field differs (errors section, ERR_SEQ).
// The CRC is computed here from the specification's polynomial (dnb_spec_consts_pkg), never
// from the design.
// Timing: the chunk is read at the falling edge before the rising edge that takes it; the
// rewrite is held on force_o / data_o from that falling edge to the next one (the bench forces
// the RDI data with it). Nothing else is driven.
module dnb_e2e_rdi_rewrite #(
    parameter int unsigned RDI_BYTES = 256,  // bytes per RDI chunk
    parameter int unsigned DIE = 0  // the receiving die (index in dnb_e2e_inject_pkg)
) (
    // Link clock
    input logic clk_i,
    // The die's RDI receive side and state: LSM in LS_ACTIVE, trained format code
    input logic rx_valid_i,
    input logic [8*RDI_BYTES-1:0] rx_data_i,
    input logic active_i,
    input logic [1:0] fmt_i,
    // The rewritten chunk, to be forced onto the RDI receive data while force_o is high
    output logic force_o,
    output logic [8*RDI_BYTES-1:0] data_o
);
  localparam int unsigned FLIT_BYTES = 256;
  localparam int unsigned CRC_BYTE = dnb_spec_consts_pkg::SPEC_CRC256_BYTE;
  localparam int unsigned SEQ_LSB = dnb_spec_consts_pkg::SPEC_H256_SEQ_LSB;
  localparam logic [31:0] POLY = dnb_spec_consts_pkg::SPEC_CRC32_POLY;
  localparam logic [7:0] SEQ_XOR = 8'h5A;  // what the rewrite XORs into the seq field

  logic [31:0] crc8_tbl[256];  // register after 8 bits v from zero (MSB first)
  logic [31:0] seq_tbl [256];  // SEQ_TERM(v): 8 bits of v, then 8 * CRC_BYTE zero bits

  // One bit of the bit-serial reference of the CRC section.
  function automatic logic [31:0] crc_bit(logic [31:0] crc, logic d);
    logic fb = crc[31] ^ d;
    crc = crc << 1;
    if (fb) crc = crc ^ POLY;
    return crc;
  endfunction

  // CRC of bytes 0 .. CRC_BYTE-1, all-ones initial value, byte 0 first.
  function automatic logic [31:0] crc_of(logic [8*FLIT_BYTES-1:0] f);
    logic [31:0] c = 32'hFFFF_FFFF;
    for (int b = 0; b < CRC_BYTE; b++) c = (c << 8) ^ crc8_tbl[c[31:24]^f[8*b+:8]];
    return c;
  endfunction

  initial begin
    for (int v = 0; v < 256; v++) begin
      automatic logic [31:0] c = '0;
      for (int i = 7; i >= 0; i--) c = crc_bit(c, 1'(v >> i));
      crc8_tbl[v] = c;
      for (int b = 0; b < 8 * CRC_BYTE; b++) c = crc_bit(c, 1'b0);
      seq_tbl[v] = c;
    end
  end

  if (RDI_BYTES == FLIT_BYTES) begin : g_rewrite
    initial begin
      force_o = 1'b0;
      data_o  = '0;
      forever begin
        @(negedge clk_i);
        // The previous rewrite ends here; the chunk is read once the bench has released it.
        force_o = 1'b0;
        #1ps;
        if (dnb_e2e_inject_pkg::seq_req[DIE] > dnb_e2e_inject_pkg::seq_done[DIE] &&
            rx_valid_i === 1'b1 && active_i === 1'b1 &&
            fmt_i == dnb_spec_consts_pkg::SPEC_FMT_256 &&
            rx_data_i[1:0] == dnb_spec_consts_pkg::SPEC_FK_DATA) begin
          automatic logic [8*FLIT_BYTES-1:0] f = rx_data_i;
          automatic logic [7:0] s = f[SEQ_LSB+:8];
          if ((crc_of(f) ^ f[8*CRC_BYTE+:32]) != seq_tbl[s]) begin
            // Not a good flit by the formats section (or the bench's CRC is wrong): counted,
            // left alone.
            dnb_e2e_inject_pkg::seq_bad_orig[DIE]++;
          end else begin
            f[SEQ_LSB+:8] = s ^ SEQ_XOR;
            f[8*CRC_BYTE+:32] = crc_of(f) ^ seq_tbl[s];
            dnb_e2e_inject_pkg::seq_orig[DIE] = s;
            dnb_e2e_inject_pkg::seq_new[DIE] = f[SEQ_LSB+:8];
            dnb_e2e_inject_pkg::seq_done[DIE]++;
            data_o  = f;
            force_o = 1'b1;
          end
        end
      end
    end
  end else begin : g_none
    // No rewrite: the 256-byte format's flit is not one chunk at this RDI width.
    assign force_o = 1'b0;
    assign data_o  = '0;
  end
endmodule
