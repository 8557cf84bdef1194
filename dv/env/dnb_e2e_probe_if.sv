// dnb_e2e_probe_if: internal states of one die that the end-to-end covergroups and
// measurements sample (dnb_e2e_cov, dnb_e2e_test). The test bench assigns every signal from
// the die's hierarchy or from the flit monitors on the die's RDI (dnb_e2e_flit_mon); nothing
// here drives the design.
interface dnb_e2e_probe_if (
    input logic clk_i  // link clock
);
  dnb_pkg::ltsm_state_e ltsm_state;
  dnb_pkg::lsm_state_e lsm_state;
  dnb_pkg::fmt_e fmt;
  logic link_up;
  logic replay;  // one-cycle pulse per replay started
  logic crc_err;  // one-cycle pulse per flit received with a CRC error
  logic [1:0] rate;
  logic half_width;
  logic reversed;  // any module reversed
  logic [7:0] lanes_failed;  // lanes marked failed, over all modules
  logic [2:0][11:0] credits;  // transmit credits held per class
  logic [11:0] credit_pool;  // CREDIT_SLOTS
  logic irq;  // the die's interrupt output (APB clock domain)
  logic [7:0] retry_used;  // unacknowledged flits in the retry buffer
  logic [7:0] retry_depth;  // RETRY_DEPTH
  logic train_held;  // the LTSM holds a training message for a later state (partner ahead)
  // The die's front-end interface at the top: its rate request and its PLL model's lock.
  logic [1:0] fe_rate;
  logic pll_lock;
  // FDI stream class, for the FDI-to-FDI latency of stream beats.
  logic fdi_tx_beat;  // a stream data item handshake on this die's FDI
  logic [4:0] fdi_rx_slots;  // stream data slots on this die's FDI receive side
  // Flit monitors on this die's RDI (dnb_e2e_flit_mon): flits sent, flits received good and
  // flits received bad (or rejected) since time 0.
  longint unsigned flit_tx;
  longint unsigned flit_rx;
  longint unsigned flit_rx_bad;
  // Among the flits sent: DATA flits, CTRL flits, and CTRL flits whose ack moved; and the RDI
  // transmit side's chunk handshake in this cycle.
  longint unsigned flit_tx_data;
  longint unsigned flit_tx_ctrl;
  longint unsigned flit_tx_ctrl_ack;
  logic rdi_tx_chunk;
  // Retry monitor (dnb_e2e_retry_mon), from the flit logs alone: naks this die accepted during
  // a replay (the replay restarted), ack-carrying flits this die sent that arrived with a CRC
  // error, replay starts this die sent, naks it received, flits this die sent that arrived
  // with a CRC error (paired with their original), CRC errors of flits from this die that no
  // sent flit pairs with, ack-carrying flits this die sent, DATA flits this die sent that no
  // ack it received covers yet.
  longint unsigned mon_nak_in_replay;
  longint unsigned mon_ack_corrupt;
  longint unsigned mon_replays;
  longint unsigned mon_naks_rx;
  longint unsigned mon_corrupt;
  longint unsigned mon_unpaired;
  longint unsigned mon_ack_sent;
  int unsigned mon_unacked;
endinterface
