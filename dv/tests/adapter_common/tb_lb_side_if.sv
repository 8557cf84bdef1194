// Test bench view of one die of the adapter loopback test: the FDI, RDI, link-management
// sideband queues and control/status of one dnb_adapter, at the widest configuration
// (1,024-bit beats, 15 received slots per class, 2,048-bit RDI chunks) so that the test bench
// classes do not depend on the configuration; the bench module connects these signals to the
// adapter's interfaces.
interface tb_lb_side_if (
    input logic clk  // link clock
);
  localparam int unsigned NCL = 3;
  localparam int unsigned MAX_BEAT_BITS = 1024;
  localparam int unsigned MAX_FSLOTS = 15;
  localparam int unsigned MAX_RDI_BITS = 2048;

  logic                                                                 rst_n;
  // FDI transmit (protocol layer model to the adapter).
  logic                [             NCL-1:0]                           tx_valid;
  logic                [             NCL-1:0]                           tx_ready;
  logic                [             NCL-1:0]                           tx_hdr;
  logic                [             NCL-1:0][MAX_BEAT_BITS-1:0]        tx_data;
  // FDI receive (adapter to the protocol layer model).
  logic                [             NCL-1:0][              3:0]        rx_count;
  logic                [             NCL-1:0][   MAX_FSLOTS-1:0]        rx_hdr;
  logic                [             NCL-1:0][   MAX_FSLOTS-1:0][127:0] rx_slot;
  // FDI credits and link status; the partner's receive pools from the parameter exchange.
  logic                [             NCL-1:0][             11:0]        cred_released;
  logic                [             NCL-1:0][             11:0]        cred_partner;
  logic                [             NCL-1:0][             11:0]        partner_pool;
  logic                                                                 link_up;
  // RDI.
  logic                                                                 rdi_tx_valid;
  logic                                                                 rdi_tx_ready;
  logic                [    MAX_RDI_BITS-1:0]                           rdi_tx_data;
  logic                                                                 rdi_rx_valid;
  logic                [    MAX_RDI_BITS-1:0]                           rdi_rx_data;
  dnb_pkg::rdi_req_e                                                    rdi_state_req;
  dnb_pkg::rdi_state_e                                                  rdi_state_sts;
  logic                [                 1:0]                           rdi_rate;
  logic                                                                 rdi_half_width;
  // Link-management sideband queues.
  logic                                                                 sb_tx_valid;
  logic                                                                 sb_tx_ready;
  dnb_pkg::sb_msg_t                                                     sb_tx_msg;
  logic                                                                 sb_rx_valid;
  logic                                                                 sb_rx_ready;
  dnb_pkg::sb_msg_t                                                     sb_rx_msg;
  // Control and status.
  dnb_pkg::dnb_ctrl_t                                                   ctrl;
  dnb_pkg::lsm_state_e                                                  lsm_state;
  dnb_pkg::fmt_e                                                        adp_fmt;
  logic                [                 7:0]                           adp_retry_used;
  logic                [dnb_pkg::NUM_ERR-1:0]                           adp_err;
  logic                [dnb_pkg::NUM_CNT-1:0]                           adp_cnt;
endinterface
