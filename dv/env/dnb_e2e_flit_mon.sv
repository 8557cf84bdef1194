// dnb_e2e_flit_mon: flit monitor on one direction of a die's RDI (test bench only), written
// from the formats section (flits on the raw boundary, CRC, sequence number in the CRC) and the
// retry receiver's rules of the adapter section. It cuts the chunk stream into flits: a flit
// position whose first granule has kind FK_PDS (or, in a CRC format, is 32'h1 or 32'h2 with
// zeros to the end of the chunk) ends the chunk; anything else starts a flit of the current
// format's size. The framing restarts at a chunk boundary while the die's LSM is not in
// LS_ACTIVE (the gearboxes' flush); on the transmit side a chunk handshake in such a cycle is
// still taken (an offered chunk is sent first).
//  - Transmit side (RX = 0): flits_o counts every flit sent (DATA, CTRL, IDLE).
//  - Both sides: data_o and ctrl_o count the DATA and CTRL flits among those of flits_o, and
//    ctrl_ack_o the CTRL flits whose ack field (ack valid) names another sequence number than
//    the last such CTRL flit of the monitor (an ack that moved; cleared by seq_reset_i).
//  - Receive side (RX = 1): flits_o counts every flit received good: CTRL and IDLE flits with
//    CRC(bytes) in their CRC field, DATA flits with CRC(bytes) ^ SEQ_TERM(r), r the monitor's
//    own count of the next DATA flit (0 after a link reset, set by a good CTRL flit with replay
//    start, advanced by each good DATA flit); in Raw every flit. A bad flit, or a good DATA
//    flit for a destination not enabled or with a reserved slot type, counts in bad_o and
//    enters the error state, in which DATA flits are dropped unchecked until a good CTRL flit
//    with replay start. seq_reset_i (the receive path in reset) clears r and the error state.
// Every flit is also appended to the die's log in dnb_e2e_flit_pkg (bytes and verdict) for the
// retry monitor. Constants come from the specification's tables (dnb_spec_consts_pkg). The
// counters wrap only past 2^64. Latency: a flit is counted at the clock edge that takes the
// chunk holding its end.
module dnb_e2e_flit_mon #(
    parameter int unsigned RDI_BYTES = 16,  // bytes per RDI chunk
    parameter int unsigned RAW_BYTES = 68,  // flit bytes in Raw format
    parameter bit RX = 1'b0,  // 1: receive side (CRC check), 0: transmit side
    parameter int unsigned DIE = 0  // the die's index in the flit logs
) (
    // Link clock
    input logic clk_i,
    // One RDI chunk per cycle with valid_i (transmit: the valid/ready handshake)
    input logic valid_i,
    input logic [8*RDI_BYTES-1:0] data_i,
    // The die's state: LSM in LS_ACTIVE, receive path in reset, trained flit format
    input logic active_i,
    input logic seq_reset_i,
    input logic [1:0] fmt_i,  // format code (formats section)
    // Counts
    output longint unsigned flits_o,
    output longint unsigned bad_o,
    output longint unsigned data_o,
    output longint unsigned ctrl_o,
    output longint unsigned ctrl_ack_o
);
  localparam int unsigned GRANULES = RDI_BYTES / 4;
  localparam int unsigned MAX_FLIT = 256;
  typedef logic [1:0] fmt_t;
  localparam fmt_t FMT_RAW = dnb_spec_consts_pkg::SPEC_FMT_RAW;
  localparam fmt_t FMT_68 = dnb_spec_consts_pkg::SPEC_FMT_68;
  localparam fmt_t FMT_256 = dnb_spec_consts_pkg::SPEC_FMT_256;
  localparam logic [1:0] FK_DATA = dnb_spec_consts_pkg::SPEC_FK_DATA;
  localparam logic [1:0] FK_CTRL = dnb_spec_consts_pkg::SPEC_FK_CTRL;
  localparam logic [1:0] FK_PDS = dnb_spec_consts_pkg::SPEC_FK_PDS;
  localparam int unsigned CRC68_BYTE = dnb_spec_consts_pkg::SPEC_CRC68_BYTE;
  localparam int unsigned CRC256_BYTE = dnb_spec_consts_pkg::SPEC_CRC256_BYTE;

  logic [8*MAX_FLIT-1:0] flit;  // bytes of the flit being collected
  int unsigned fill;  // bytes collected; 0 at a flit position
  bit err_state;  // receive side: DATA flits dropped until a replay start
  logic [7:0] r;  // receive side: number of the next DATA flit
  logic [31:0] crc8_tbl[2][256];  // byte-wise CRC tables: [0] CRC-16, [1] CRC-32C
  logic [31:0] seq_tbl[2][256];  // SEQ_TERM(s): [0] 68-byte, [1] 256-byte format
  longint unsigned cyc;  // link clock cycles since time 0
  int unsigned epoch;  // link resets seen (seq_reset_i rising)
  bit seq_reset_q;  // seq_reset_i one cycle earlier
  bit ack_seen;  // a CTRL flit with ack valid was counted since the last link reset
  logic [7:0] ack_last;  // its ack sequence number

  // One bit of the bit-serial reference of the CRC section: fb = crc[msb] ^ d; crc <<= 1;
  // if (fb) crc ^= POLY.
  function automatic logic [31:0] crc_bit(logic [31:0] crc, logic d, int unsigned w);
    logic [31:0] mask = (w == 32) ? 32'hFFFF_FFFF : 32'h0000_FFFF;
    logic [31:0] poly = (w == 32) ? dnb_spec_consts_pkg::SPEC_CRC32_POLY :
        {16'h0, dnb_spec_consts_pkg::SPEC_CRC16_POLY};
    logic fb = crc[w-1] ^ d;
    crc = (crc << 1) & mask;
    if (fb) crc = crc ^ poly;
    return crc;
  endfunction

  initial begin
    for (int p = 0; p < 2; p++) begin
      automatic int unsigned w = (p == 0) ? 16 : 32;
      automatic int unsigned cov = (p == 0) ? CRC68_BYTE : CRC256_BYTE;
      for (int v = 0; v < 256; v++) begin
        // Table entry: the register after 8 bits v from a zero register (MSB first).
        automatic logic [31:0] c = '0;
        for (int i = 7; i >= 0; i--) c = crc_bit(c, 1'(v >> i), w);
        crc8_tbl[p][v] = c;
        // SEQ_TERM(v): 8 bits of v, then 8 * covered bytes zero bits.
        for (int b = 0; b < 8 * cov; b++) c = crc_bit(c, 1'b0, w);
        seq_tbl[p][v] = c;
      end
    end
  end

  // CRC of the covered bytes (byte 0 first), all-ones initial value, byte-wise from the table.
  function automatic logic [31:0] crc_of(logic [8*MAX_FLIT-1:0] f, int unsigned p);
    int unsigned w = (p == 0) ? 16 : 32;
    int unsigned cov = (p == 0) ? CRC68_BYTE : CRC256_BYTE;
    logic [31:0] mask = (w == 32) ? 32'hFFFF_FFFF : 32'h0000_FFFF;
    logic [31:0] c = mask;
    for (int b = 0; b < cov; b++) begin
      logic [7:0] idx = 8'(c >> (w - 8)) ^ f[8*b+:8];
      c = ((c << 8) & mask) ^ crc8_tbl[p][idx];
    end
    return c;
  endfunction

  function automatic int unsigned flit_bytes(fmt_t f);
    if (f == FMT_256) return 256;
    if (f == FMT_68) return 68;
    return RAW_BYTES;
  endfunction

  // One record in the die's flit log.
  function automatic void log_flit(fmt_t f, dnb_e2e_flit_pkg::flit_verdict_e v, bit crc_bad);
    dnb_e2e_flit_pkg::flit_rec_t rec;
    rec.cyc = cyc;
    rec.epoch = epoch;
    rec.verdict = v;
    rec.crc_bad = crc_bad;
    rec.fmt = f;
    rec.bytes = flit;
    rec.fresh_nak = 1'b0;
    rec.replay_no = 0;
    if (RX) dnb_e2e_flit_pkg::rx_log[DIE].push_back(rec);
    else dnb_e2e_flit_pkg::tx_log[DIE].push_back(rec);
  endfunction

  // One flit counted in flits_o: its kind's count, and a CTRL flit's ack field.
  function automatic void count_kind(int unsigned hdr_slot);
    logic [7:0] aseq = flit[hdr_slot+dnb_spec_consts_pkg::SPEC_CTRL_ACK_SEQ_LSB+:8];
    flits_o++;
    if (flit[1:0] == FK_DATA) data_o++;
    if (flit[1:0] == FK_CTRL) begin
      ctrl_o++;
      if (flit[hdr_slot+dnb_spec_consts_pkg::SPEC_CTRL_ACK_BIT] && (!ack_seen || aseq != ack_last))
      begin
        ctrl_ack_o++;
        ack_seen = 1'b1;
        ack_last = aseq;
      end
    end
  endfunction

  // A whole flit: counted (transmit), or checked and counted (receive).
  function automatic void take_flit(fmt_t f);
    int unsigned p = (f == FMT_256) ? 1 : 0;
    int unsigned hdr_slot = (f == FMT_256) ? dnb_spec_consts_pkg::SPEC_H256_SLOT0_BIT :
        dnb_spec_consts_pkg::SPEC_H68_SLOT0_BIT;
    int unsigned n_slots = (f == FMT_256) ? dnb_spec_consts_pkg::SPEC_H256_SLOTS :
        dnb_spec_consts_pkg::SPEC_H68_SLOTS;
    int unsigned map_lsb = (f == FMT_256) ? dnb_spec_consts_pkg::SPEC_H256_MAP_LSB :
        dnb_spec_consts_pkg::SPEC_H68_MAP_LSB;
    int unsigned cov = (p == 0) ? CRC68_BYTE : CRC256_BYTE;
    logic [1:0] kind = flit[1:0];
    logic [31:0] field;
    logic [31:0] syn;
    bit rejected = 1'b0;
    if (!RX || f == FMT_RAW) begin
      count_kind(hdr_slot);
      log_flit(f, RX ? dnb_e2e_flit_pkg::FV_GOOD : dnb_e2e_flit_pkg::FV_SENT, 1'b0);
      return;
    end
    field = (p == 0) ? {16'h0, flit[8*cov+:16]} : flit[8*cov+:32];
    syn   = crc_of(flit, p) ^ field;
    if (kind == FK_DATA) begin
      if (err_state) begin
        // Dropped unchecked; logged with its own CRC verdict (SEQ_TERM unknown: any r).
        log_flit(f, dnb_e2e_flit_pkg::FV_DROPPED, 1'b0);
        return;
      end
      for (int i = 0; i < n_slots; i++) begin
        if (flit[map_lsb+3*i+:3] == dnb_spec_consts_pkg::SPEC_ST_RSVD) rejected = 1'b1;
      end
      if (flit[dnb_spec_consts_pkg::SPEC_HDR_STACK_BIT]) rejected = 1'b1;  // not enabled
      if (syn == seq_tbl[p][r] && !rejected) begin
        count_kind(hdr_slot);
        r++;
        log_flit(f, dnb_e2e_flit_pkg::FV_GOOD, 1'b0);
      end else begin
        bad_o++;
        err_state = 1'b1;
        log_flit(f, dnb_e2e_flit_pkg::FV_BAD, syn != seq_tbl[p][r]);
      end
    end else if (syn == 0) begin
      count_kind(hdr_slot);
      if (kind == FK_CTRL && flit[hdr_slot+dnb_spec_consts_pkg::SPEC_CTRL_REPLAY_BIT]) begin
        r = flit[hdr_slot+dnb_spec_consts_pkg::SPEC_CTRL_REPLAY_SEQ_LSB+:8];
        err_state = 1'b0;
      end
      log_flit(f, dnb_e2e_flit_pkg::FV_GOOD, 1'b0);
    end else begin
      bad_o++;
      err_state = 1'b1;
      log_flit(f, dnb_e2e_flit_pkg::FV_BAD, 1'b1);
    end
  endfunction

  initial begin
    flits_o = 0;
    bad_o = 0;
    data_o = 0;
    ctrl_o = 0;
    ctrl_ack_o = 0;
    ack_seen = 1'b0;
    ack_last = '0;
    fill = 0;
    err_state = 1'b0;
    r = '0;
    flit = '0;
    cyc = 0;
    epoch = 0;
    seq_reset_q = 1'b0;
    forever begin
      @(posedge clk_i);
      cyc++;
      if (seq_reset_i && !seq_reset_q) epoch++;
      if (seq_reset_i) ack_seen = 1'b0;
      seq_reset_q = seq_reset_i;
      if (RX && seq_reset_i) begin
        r = '0;
        err_state = 1'b0;
      end
      if (valid_i && (active_i || !RX)) begin
        automatic int unsigned fb = flit_bytes(fmt_i);
        automatic bit crc_fmt = (fmt_i != FMT_RAW);
        for (int g = 0; g < GRANULES; g++) begin
          automatic logic [31:0] gr = data_i[32*g+:32];
          if (fill == 0 && fb != RDI_BYTES) begin
            automatic bit rest_zero = 1'b1;
            for (int k = g + 1; k < GRANULES; k++) if (data_i[32*k+:32] != 0) rest_zero = 1'b0;
            if (gr[1:0] == FK_PDS) begin
              // A PDS, or a framing error (the next flit is bad either way when it is one).
              if (gr != dnb_spec_consts_pkg::SPEC_PDS_GRANULE || !rest_zero) begin
                if (RX) begin
                  bad_o++;
                  err_state = 1'b1;
                end
              end
              break;
            end
            if (crc_fmt && rest_zero && (gr == 32'h1 || gr == 32'h2)) begin
              if (RX) begin
                bad_o++;
                err_state = 1'b1;
              end
              break;
            end
          end
          flit[8*fill+:32] = gr;
          fill += 4;
          if (fill >= fb) begin
            take_flit(fmt_i);
            fill = 0;
            flit = '0;
          end
        end
      end else if (!active_i) begin
        fill = 0;
        flit = '0;
      end
    end
  end
endmodule
