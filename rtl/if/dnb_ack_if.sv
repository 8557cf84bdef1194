// dnb_ack_if: acknowledgement state between the adapter's receive and transmit paths, link clock.
// Local receive state (retry receiver to retry transmitter), levels unless noted:
//  - ack_seq: last good DATA sequence number received; ack_due: an ack must go out now (the
//    ack threshold or ack timeout was reached); nak_due: a nak must go out now (error entry or
//    nak repeat timeout).
//  - ack_sent / nak_sent: one-cycle pulses from the transmitter when a flit carrying the
//    current ack_seq as an ACK / NAK was sent.
// Partner's acknowledgements (unpacker to retry transmitter), one-cycle pulses with values:
//  - rx_ack_valid + rx_ack_seq: the partner received every DATA flit up to rx_ack_seq.
//  - rx_nak_valid + rx_nak_seq: the partner asks for a replay from rx_nak_seq + 1.
interface dnb_ack_if;
  localparam int unsigned SB = dnb_cfg_pkg::SEQ_BITS;

  logic          ack_due;
  logic [SB-1:0] ack_seq;
  logic          nak_due;
  logic          ack_sent;
  logic          nak_sent;
  logic          rx_ack_valid;
  logic [SB-1:0] rx_ack_seq;
  logic          rx_nak_valid;
  logic [SB-1:0] rx_nak_seq;

  modport retry_rx(output ack_due, ack_seq, nak_due, input ack_sent, nak_sent);
  modport retry_tx(
      input ack_due, ack_seq, nak_due, rx_ack_valid, rx_ack_seq, rx_nak_valid, rx_nak_seq,
      output ack_sent, nak_sent
  );
  modport unpacker(output rx_ack_valid, rx_ack_seq, rx_nak_valid, rx_nak_seq);
  modport monitor(
      input ack_due, ack_seq, nak_due, ack_sent, nak_sent, rx_ack_valid, rx_ack_seq, rx_nak_valid,
      input rx_nak_seq
  );
endinterface
