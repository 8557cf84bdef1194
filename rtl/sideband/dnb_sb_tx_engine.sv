// dnb_sb_tx_engine: sideband packet serializer, sideband clock domain.
//
// Function: takes one message (dnb_pkg::sb_msg_t), builds the 64-bit header with the CRC-8
//   check byte (dnb_sb_crc8) and sends it as 2 words (no data) or 4 words (with data) on
//   consecutive cycles with sb_tx_valid_o high, word 0 = header [31:0], word 1 = header
//   [63:32], words 2 and 3 = data [31:0] and [63:32]. Every packet is followed by at least one
//   cycle with sb_tx_valid_o low, so the receiver can find the next packet start.
// Latency: a message accepted in cycle t has word 0 on sb_tx_word_o in cycle t+1.
// Throughput: one packet every 3 cycles (2 words) or 5 cycles (4 words).
// Handshakes: msg_valid_i/msg_ready_o valid/ready; msg_ready_o is high in every cycle that
//   is not sending a word (a message taken during the gap cycle starts right after it).
//   sb_tx_word_o and sb_tx_valid_o come from flops.
module dnb_sb_tx_engine (
    // Sideband clock and reset (synchronous, active low)
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Message to send
    input  logic                    msg_valid_i,
    output logic                    msg_ready_o,
    input  dnb_pkg::sb_msg_t        msg_i,
    // Sideband words to the front end
    output logic             [31:0] sb_tx_word_o,
    output logic                    sb_tx_valid_o
);
  import dnb_pkg::*;

  localparam int unsigned PktBits = 128;

  typedef enum logic [1:0] {
    TX_IDLE = 2'd0,  // nothing to send
    TX_SEND = 2'd1,  // one packet word per cycle
    TX_GAP  = 2'd2   // the idle cycle after a packet
  } tx_state_e;

  tx_state_e               state_q;
  tx_state_e               state_d;
  logic      [        1:0] words_left_q;  // words after the current one
  logic      [        1:0] words_left_d;
  logic      [PktBits-1:0] pkt_q;  // word on the output in [31:0], next words above
  logic      [PktBits-1:0] pkt_d;
  logic                    pkt_en;
  logic                    accept;
  sb_hdr_t                 hdr;
  logic      [        7:0] check;

  // ---------------------------------------------------------------------------------------
  // Packet build: header fields and check byte from the message.
  // ---------------------------------------------------------------------------------------
  assign hdr.opcode   = msg_i.opcode;
  assign hdr.mclass   = msg_i.mclass;
  assign hdr.has_data = msg_i.has_data;
  assign hdr.tag      = msg_i.tag;
  assign hdr.info     = msg_i.info;
  assign hdr.rsvd     = '0;
  assign hdr.check    = check;

  dnb_sb_crc8 u_crc (
      .bytes_i   ({msg_i.data, hdr[55:0]}),
      .has_data_i(msg_i.has_data),
      .crc_o     (check)
  );

  assign msg_ready_o = (state_q != TX_SEND);
  assign accept      = msg_valid_i && msg_ready_o;

  // ---------------------------------------------------------------------------------------
  // State register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= TX_IDLE;
      words_left_q <= '0;
    end else begin
      state_q      <= state_d;
      words_left_q <= words_left_d;
    end
  end

  // Packet shift register: datapath, loaded on accept and shifted while sending.
  always_ff @(posedge clk_i) begin
    if (pkt_en) begin
      pkt_q <= pkt_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  always_comb begin : p_next_state
    state_d      = state_q;
    words_left_d = words_left_q;
    unique case (state_q)
      TX_IDLE, TX_GAP: begin
        if (accept) begin
          state_d      = TX_SEND;
          words_left_d = msg_i.has_data ? 2'd3 : 2'd1;
        end else begin
          state_d = TX_IDLE;
        end
      end
      TX_SEND: begin
        if (words_left_q == 2'd0) begin
          state_d = TX_GAP;
        end else begin
          words_left_d = words_left_q - 2'd1;
        end
      end
      default: state_d = TX_IDLE;
    endcase
  end

  always_comb begin : p_next_pkt
    pkt_en = 1'b0;
    pkt_d  = pkt_q;
    if (accept) begin
      pkt_en = 1'b1;
      pkt_d  = {msg_i.data, hdr};
    end else if (state_q == TX_SEND) begin
      pkt_en = 1'b1;
      pkt_d  = {32'h0, pkt_q[PktBits-1:32]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign sb_tx_valid_o = (state_q == TX_SEND);
  assign sb_tx_word_o  = pkt_q[31:0];

endmodule
