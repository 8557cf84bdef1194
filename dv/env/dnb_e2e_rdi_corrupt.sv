// dnb_e2e_rdi_corrupt: corrupts chosen flits on one die's RDI receive side (test bench only),
// as a bit error on a lane would (the scrambler is additive, so a flipped lane bit is one
// flipped bit of the descrambled chunk). It cuts the chunk stream into flits as the RDI flit
// monitor does (dnb_e2e_flit_mon: formats section, flits on the raw boundary; PDS and
// framing restart at a chunk boundary; framing restarts while the LSM is not in LS_ACTIVE).
// While dnb_e2e_corrupt_pkg::req[DIE][k] is above done[DIE][k], the next flit of kind k whose
// first granule and flipped bit lie in one chunk gets that bit flipped: a DATA flit bit 12 of
// slot 0, a CTRL flit with replay start and an IDLE flit bit 4 of slot 0 (no CTRL slot field
// uses bits 3 to 7). Its kind field is kept, and its CRC no longer checks (formats section:
// the CRC detects every single-bit error).
// Timing: the chunk is read at the falling edge before the rising edge that takes it; the
// corrupted chunk is held on force_o / data_o from that falling edge to the next one (the
// bench forces the RDI data with it). Nothing else is driven.
module dnb_e2e_rdi_corrupt #(
    parameter int unsigned RDI_BYTES = 16,  // bytes per RDI chunk
    parameter int unsigned RAW_BYTES = 68,  // flit bytes in Raw format
    parameter int unsigned DIE = 0  // the receiving die (index in dnb_e2e_corrupt_pkg)
) (
    // Link clock
    input logic clk_i,
    // The die's RDI receive side and state: LSM in LS_ACTIVE, trained format code
    input logic rx_valid_i,
    input logic [8*RDI_BYTES-1:0] rx_data_i,
    input logic active_i,
    input logic [1:0] fmt_i,
    // The corrupted chunk, to be forced onto the RDI receive data while force_o is high
    output logic force_o,
    output logic [8*RDI_BYTES-1:0] data_o
);
  import dnb_spec_consts_pkg::*;
  import dnb_e2e_corrupt_pkg::*;
  localparam int unsigned GRANULES = RDI_BYTES / 4;
  localparam int unsigned DATA_FLIP = 12;  // bit of slot 0 flipped in a DATA flit
  localparam int unsigned CTRL_FLIP = 4;  // bit of slot 0 flipped in a CTRL or IDLE flit

  int unsigned fill;  // bytes of the current flit already taken; 0 at a flit position

  function automatic int unsigned flit_bytes(logic [1:0] f);
    if (f == SPEC_FMT_256) return 256;
    if (f == SPEC_FMT_68) return 68;
    return RAW_BYTES;
  endfunction

  function automatic int unsigned slot0_bit(logic [1:0] f);
    return (f == SPEC_FMT_256) ? SPEC_H256_SLOT0_BIT : SPEC_H68_SLOT0_BIT;
  endfunction

  initial begin
    force_o = 1'b0;
    data_o = '0;
    fill = 0;
    forever begin
      @(negedge clk_i);
      // The previous corruption ends here; the chunk is read once the bench has released it.
      force_o = 1'b0;
      #1ps;
      if (rx_valid_i === 1'b1 && active_i === 1'b1) begin
        automatic logic [8*RDI_BYTES-1:0] c = rx_data_i;
        automatic int unsigned fb = flit_bytes(fmt_i);
        automatic bit crc_fmt = (fmt_i != SPEC_FMT_RAW);
        automatic bit hit = 1'b0;
        for (int g = 0; g < GRANULES; g++) begin
          automatic logic [31:0] gr = c[32*g+:32];
          if (fill == 0 && fb != RDI_BYTES) begin
            automatic bit rest_zero = 1'b1;
            for (int k = g + 1; k < GRANULES; k++) if (c[32*k+:32] != 0) rest_zero = 1'b0;
            if (gr[1:0] == SPEC_FK_PDS) break;  // a PDS (or a framing error) ends the chunk
            if (crc_fmt && rest_zero && (gr == 32'h1 || gr == 32'h2)) break;
          end
          if (fill == 0 && crc_fmt && !hit) begin
            // A flit starts at granule g: its kind and, for a CTRL flit, the replay bit.
            automatic int unsigned s0 = 32 * g + slot0_bit(fmt_i);
            automatic int unsigned k = CK_NUM;
            automatic int unsigned flip = 0;
            if (gr[1:0] == SPEC_FK_DATA) begin
              k = CK_DATA;
              flip = s0 + DATA_FLIP;
            end else if (gr[1:0] == SPEC_FK_CTRL && s0 + SPEC_CTRL_REPLAY_BIT < 8 * RDI_BYTES &&
                         c[s0+SPEC_CTRL_REPLAY_BIT]) begin
              k = CK_REPLAY;
              flip = s0 + CTRL_FLIP;
            end else if (gr[1:0] == SPEC_FK_IDLE) begin
              k = CK_IDLE;
              flip = s0 + CTRL_FLIP;
            end
            if (k != CK_NUM && flip < 8 * RDI_BYTES && req[DIE][k] > done[DIE][k]) begin
              c[flip] = !c[flip];
              done[DIE][k]++;
              hit = 1'b1;
            end
          end
          fill += 4;
          if (fill >= fb) fill = 0;
        end
        if (hit) begin
          data_o  = c;
          force_o = 1'b1;
        end
      end else if (active_i !== 1'b1) begin
        fill = 0;
      end
    end
  end
endmodule
