// dnb_sb_crc8: check byte of a sideband packet (formats section, sideband packets).
//
// Function: CRC-8 with polynomial SB_CHECK_POLY (0x07), initial value zero, MSB first, over
//   header bits [55:0] (bytes 0..6) and, when has_data_i, data bits [63:0] (bytes 7..14 of
//   bytes_i), bytes in order from byte 0. Byte k of bytes_i is bits [8k+7:8k].
// Latency: combinational (an XOR network of at most 120 inputs per output bit, for the
//   sideband clock).
// Handshakes: none.
module dnb_sb_crc8 (
    // Packet bytes: header bits [55:0] in [55:0], data bits [63:0] in [119:56]
    input  logic [119:0] bytes_i,
    // Data present: the check covers 15 bytes, else 7
    input  logic         has_data_i,
    // Check byte
    output logic [  7:0] crc_o
);

  localparam int unsigned HdrBytes = 7;
  localparam int unsigned AllBytes = 15;

  // One byte into the bit-serial CRC, bit 7 first.
  function automatic logic [7:0] crc_byte(logic [7:0] crc_in, logic [7:0] byte_in);
    logic [7:0] crc;
    logic       feedback;
    crc = crc_in;
    for (int b = 7; b >= 0; b--) begin
      feedback = crc[7] ^ byte_in[b];
      crc      = {crc[6:0], 1'b0};
      if (feedback) begin
        crc = crc ^ dnb_pkg::SB_CHECK_POLY;
      end
    end
    return crc;
  endfunction

  logic [7:0] crc_hdr;
  logic [7:0] crc_all;

  always_comb begin : p_crc_hdr
    crc_hdr = 8'h00;
    for (int k = 0; k < HdrBytes; k++) begin
      crc_hdr = crc_byte(crc_hdr, bytes_i[8*k+:8]);
    end
  end

  always_comb begin : p_crc_all
    crc_all = crc_hdr;
    for (int k = HdrBytes; k < AllBytes; k++) begin
      crc_all = crc_byte(crc_all, bytes_i[8*k+:8]);
    end
  end

  assign crc_o = has_data_i ? crc_all : crc_hdr;

endmodule
