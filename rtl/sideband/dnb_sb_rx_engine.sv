// dnb_sb_rx_engine: sideband packet deserializer and checker, sideband clock domain.
//
// Function: registers the front end's sideband words, starts a packet at the first valid word
//   after a cycle with valid low and collects up to four words. At the first idle cycle after
//   the packet it checks length (2 words without data, 4 with, a packet cut short or running
//   long is a length error), class (not SBC_RSVD), opcode (training: substate index up to
//   LT_TRAINERROR; link management 0x01..0x08; register access 0x01..0x04) and the CRC-8
//   check byte. A good packet becomes a message on msg_o; a bad one is dropped with a
//   one-cycle err_o.
// Latency: the message is valid 3 cycles after the cycle in which the last word is on
//   sb_rx_word_i (input register, idle-cycle detection, check register).
// Handshakes: msg_valid_o/msg_ready_i valid/ready; msg_o holds until accepted. The wire has no
//   backpressure: a good packet that completes while the previous message still waits is
//   dropped with err_o (overflow; the downstream crossing drains far faster than packets
//   arrive, so this needs a receive queue held full).
module dnb_sb_rx_engine (
    // Sideband clock and reset (synchronous, active low)
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Sideband words from the front end
    input  logic             [31:0] sb_rx_word_i,
    input  logic                    sb_rx_valid_i,
    // Received message
    output logic                    msg_valid_o,
    input  logic                    msg_ready_i,
    output dnb_pkg::sb_msg_t        msg_o,
    // Packet dropped (check, class, length, opcode or overflow), one-cycle pulse
    output logic                    err_o
);
  import dnb_pkg::*;

  localparam int unsigned MaxWords = 4;
  localparam logic [2:0] WordsNoData = 3'd2;
  localparam logic [2:0] WordsData = 3'd4;
  localparam logic [7:0] LmOpcodeLast = LM_LINKERROR;
  localparam logic [7:0] RrOpcodeLast = RR_WR_CPL;

  logic    [31:0] word_q;  // input register (datapath)
  logic           valid_q;  // input register (control)
  logic           in_pkt_q;  // the previous cycle had a valid word
  logic    [ 2:0] count_q;  // words collected in this packet
  logic           long_q;  // more words than the header allows
  logic    [31:0] pkt_q                                            [MaxWords];
  logic           pkt_end;
  logic           pkt_start;
  logic           take_word;
  sb_hdr_t        hdr;
  logic    [63:0] data;
  logic    [ 7:0] check;
  logic           len_ok;
  logic           class_ok;
  logic           opcode_ok;
  logic           good;
  logic           out_valid_q;
  sb_msg_t        out_msg_q;
  logic           err_q;

  // ---------------------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      in_pkt_q <= 1'b0;
    end else begin
      valid_q  <= sb_rx_valid_i;
      in_pkt_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_rx_valid_i) begin
      word_q <= sb_rx_word_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Framing: a packet starts at a valid word after an idle cycle and ends at the next idle
  // cycle.
  // ---------------------------------------------------------------------------------------
  assign pkt_start = valid_q && !in_pkt_q;
  assign pkt_end   = !valid_q && in_pkt_q;
  assign take_word = valid_q && (pkt_start || (count_q < 3'(MaxWords)));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      long_q  <= 1'b0;
    end else if (pkt_start) begin
      count_q <= 3'd1;
      long_q  <= 1'b0;
    end else if (valid_q) begin
      if (count_q < 3'(MaxWords)) begin
        count_q <= count_q + 3'd1;
      end else begin
        long_q <= 1'b1;
      end
    end
  end

  // Packet words: datapath, written only with a word.
  always_ff @(posedge clk_i) begin
    if (take_word) begin
      pkt_q[pkt_start?2'd0 : count_q[1:0]] <= word_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Checks at the end of the packet
  // ---------------------------------------------------------------------------------------
  assign hdr  = {pkt_q[1], pkt_q[0]};
  assign data = {pkt_q[3], pkt_q[2]};

  dnb_sb_crc8 u_crc (
      .bytes_i   ({data, hdr[55:0]}),
      .has_data_i(hdr.has_data),
      .crc_o     (check)
  );

  assign len_ok   = !long_q && (count_q == (hdr.has_data ? WordsData : WordsNoData));
  assign class_ok = (hdr.mclass != SBC_RSVD);

  always_comb begin : p_opcode_ok
    unique case (sb_class_e'(hdr.mclass))
      SBC_TRAIN: opcode_ok = (hdr.opcode[7:6] == 2'b00) && (hdr.opcode[5:1] <= 5'(LT_TRAINERROR));
      SBC_LINK:  opcode_ok = (hdr.opcode >= 8'h01) && (hdr.opcode <= LmOpcodeLast);
      SBC_REG:   opcode_ok = (hdr.opcode >= 8'h01) && (hdr.opcode <= RrOpcodeLast);
      default:   opcode_ok = 1'b0;
    endcase
  end

  assign good = len_ok && class_ok && opcode_ok && (check == hdr.check);

  // ---------------------------------------------------------------------------------------
  // Output message register and error pulse
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      err_q       <= 1'b0;
    end else begin
      err_q <= pkt_end && (!good || (out_valid_q && !msg_ready_i));
      if (pkt_end && good && (!out_valid_q || msg_ready_i)) begin
        out_valid_q <= 1'b1;
      end else if (msg_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pkt_end && good && (!out_valid_q || msg_ready_i)) begin
      out_msg_q.mclass   <= hdr.mclass;
      out_msg_q.opcode   <= hdr.opcode;
      out_msg_q.tag      <= hdr.tag;
      out_msg_q.info     <= hdr.info;
      out_msg_q.has_data <= hdr.has_data;
      out_msg_q.data     <= hdr.has_data ? data : 64'h0;
    end
  end

  assign msg_valid_o = out_valid_q;
  assign msg_o       = out_msg_q;
  assign err_o       = err_q;

endmodule
