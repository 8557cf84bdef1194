// Test bench view of one side of the retry engine test: the source and output of dnb_retry_tx,
// the receive input of dnb_crc_check and the unpacker model, the retry receiver's decision, the
// acknowledgement interface, the controls and the status pulses. Flits are held at the widest
// flit (2,048 bits) so that the test bench classes do not depend on the configuration; the
// bench module connects these signals to the units' interfaces.
interface tb_retry_side_if (
    input logic clk  // link clock
);
  localparam int unsigned MAX_BITS = 2048;

  logic                               rst_n;
  // Packer model to dnb_retry_tx.in.
  logic                               src_valid;
  logic                               src_ready;
  logic          [MAX_BITS-1:0]       src_flit;
  // dnb_retry_tx.out to the channel.
  logic                               out_valid;
  logic                               out_ready;
  logic                               out_replay;
  logic          [MAX_BITS-1:0]       out_flit;
  // Channel to dnb_crc_check.in and the unpacker model (no backpressure).
  logic                               rx_valid;
  logic          [MAX_BITS-1:0]       rx_flit;
  // Retry receiver decision (dnb_rxdec_if).
  logic                               dec_valid;
  logic                               dec_deliver;
  logic                               dec_reject;
  // Acknowledgements (dnb_ack_if); rx_* are driven by the unpacker model.
  logic                               ack_due;
  logic          [         7:0]       ack_seq;
  logic                               nak_due;
  logic                               ack_sent;
  logic                               nak_sent;
  logic                               rx_ack_valid;
  logic          [         7:0]       rx_ack_seq;
  logic                               rx_nak_valid;
  logic          [         7:0]       rx_nak_seq;
  // Controls.
  dnb_pkg::fmt_e                      fmt;
  logic          [        15:0]       replay_timeout;
  logic          [         3:0]       replay_max;
  logic          [         7:0]       ack_threshold;
  logic          [        15:0]       ack_timeout;
  logic                               link_reset;
  logic                               replay_all;
  logic          [         2:0][11:0] cred;
  // Status.
  logic                               buf_empty;
  logic          [         7:0]       used;
  logic                               escalate;
  logic                               replay;
  logic                               flit_tx;
  logic                               crc_err;
  logic                               seq_err;
  logic                               flit_rx;
endinterface
