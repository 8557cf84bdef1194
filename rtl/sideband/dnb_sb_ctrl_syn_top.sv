// dnb_sb_ctrl_syn_top: synthesis top of the sideband controller (dnb_sb_ctrl),
// for its layout alone (make pnr PNR_UNITS=sb_ctrl).
// Kept with the unit: a change of its ports or interfaces is made here too. Flat ports,
// one per signal of each interface port's modport, named <port>_<signal>; no logic besides
// the unit: latency and handshakes are the unit's.
module dnb_sb_ctrl_syn_top #(
    parameter string CONFIG = "RFCTL",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned CSR_NE = dnb_pkg::NUM_ERR,
    localparam int unsigned CSR_NC = dnb_pkg::NUM_CNT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sb_clk_i,
    input logic sb_rst_ni,
    // train_tx: dnb_sb_msg_if.dst
    input logic train_tx_valid,
    input dnb_pkg::sb_msg_t train_tx_msg,
    output logic train_tx_ready,
    // link_tx: dnb_sb_msg_if.dst
    input logic link_tx_valid,
    input dnb_pkg::sb_msg_t link_tx_msg,
    output logic link_tx_ready,
    // reg_tx: dnb_sb_msg_if.dst
    input logic reg_tx_valid,
    input dnb_pkg::sb_msg_t reg_tx_msg,
    output logic reg_tx_ready,
    // train_rx: dnb_sb_msg_if.src
    output logic train_rx_valid,
    output dnb_pkg::sb_msg_t train_rx_msg,
    input logic train_rx_ready,
    // link_rx: dnb_sb_msg_if.src
    output logic link_rx_valid,
    output dnb_pkg::sb_msg_t link_rx_msg,
    input logic link_rx_ready,
    // reg_rx: dnb_sb_msg_if.src
    output logic reg_rx_valid,
    output dnb_pkg::sb_msg_t reg_rx_msg,
    input logic reg_rx_ready,
    // fe: dnb_fe_if.sb
    output logic [31:0] fe_sb_tx_word,
    output logic fe_sb_tx_valid,
    input logic [31:0] fe_sb_rx_word,
    input logic fe_sb_rx_valid,
    // csr: dnb_csr_if.sb
    input dnb_pkg::dnb_ctrl_t csr_ctrl,
    output logic [CSR_NE-1:0] csr_sb_err,
    output logic [CSR_NC-1:0] csr_sb_cnt
);

  dnb_sb_msg_if #() train_tx ();
  dnb_sb_msg_if #() link_tx ();
  dnb_sb_msg_if #() reg_tx ();
  dnb_sb_msg_if #() train_rx ();
  dnb_sb_msg_if #() link_rx ();
  dnb_sb_msg_if #() reg_rx ();
  dnb_fe_if #(.CFG(CFG)) fe ();
  dnb_csr_if #(.CFG(CFG)) csr ();

  assign train_tx.valid = train_tx_valid;
  assign train_tx.msg = train_tx_msg;
  assign train_tx_ready = train_tx.ready;
  assign link_tx.valid = link_tx_valid;
  assign link_tx.msg = link_tx_msg;
  assign link_tx_ready = link_tx.ready;
  assign reg_tx.valid = reg_tx_valid;
  assign reg_tx.msg = reg_tx_msg;
  assign reg_tx_ready = reg_tx.ready;
  assign train_rx_valid = train_rx.valid;
  assign train_rx_msg = train_rx.msg;
  assign train_rx.ready = train_rx_ready;
  assign link_rx_valid = link_rx.valid;
  assign link_rx_msg = link_rx.msg;
  assign link_rx.ready = link_rx_ready;
  assign reg_rx_valid = reg_rx.valid;
  assign reg_rx_msg = reg_rx.msg;
  assign reg_rx.ready = reg_rx_ready;
  assign fe_sb_tx_word = fe.sb_tx_word;
  assign fe_sb_tx_valid = fe.sb_tx_valid;
  assign fe.sb_rx_word = fe_sb_rx_word;
  assign fe.sb_rx_valid = fe_sb_rx_valid;
  assign csr.ctrl = csr_ctrl;
  assign csr_sb_err = csr.sb_err;
  assign csr_sb_cnt = csr.sb_cnt;

  dnb_sb_ctrl #(
      .CFG(CFG)
  ) u_sb_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sb_clk_i(sb_clk_i),
      .sb_rst_ni(sb_rst_ni),
      .train_tx(train_tx),
      .link_tx(link_tx),
      .reg_tx(reg_tx),
      .train_rx(train_rx),
      .link_rx(link_rx),
      .reg_rx(reg_rx),
      .fe(fe),
      .csr(csr)
  );

endmodule
