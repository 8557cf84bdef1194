// dnb_adapter_syn_top: synthesis top of the die-to-die adapter (dnb_adapter),
// for its layout alone (make pnr PNR_UNITS=adapter).
// Kept with the unit: a change of its ports or interfaces is made here too. Flat ports,
// one per signal of each interface port's modport, named <port>_<signal>; no logic besides
// the unit: latency and handshakes are the unit's.
module dnb_adapter_syn_top #(
    parameter string CONFIG = "RFCTL",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned FDI_NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned FDI_BEAT_BITS = CFG.AXI_DATA_BITS,
    localparam int unsigned FDI_FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned FDI_SB = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned FDI_CB = dnb_cfg_pkg::CRED_CNT_BITS,
    localparam int unsigned FDI_CNTW = $clog2(FDI_FSLOTS + 1),
    localparam int unsigned FDI_ML = dnb_pkg::MAX_LEAD_SLOTS,
    localparam int unsigned FDI_LW = dnb_pkg::LEAD_COUNT_BITS,
    localparam int unsigned RDI_RDI_BITS = 8 * dnb_cfg_pkg::rdi_bytes(CFG),
    localparam int unsigned CSR_NE = dnb_pkg::NUM_ERR,
    localparam int unsigned CSR_NC = dnb_pkg::NUM_CNT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic prot_reset_i,
    // fdi: dnb_fdi_if.adapter
    input logic [FDI_NCL-1:0] fdi_tx_valid,
    input logic [FDI_NCL-1:0] fdi_tx_hdr,
    input logic [FDI_NCL-1:0][FDI_BEAT_BITS-1:0] fdi_tx_data,
    input logic [FDI_NCL-1:0][FDI_LW-1:0] fdi_tx_lead_count,
    input logic [FDI_NCL-1:0][FDI_ML-1:0][FDI_SB-1:0] fdi_tx_lead,
    input logic [FDI_NCL-1:0][FDI_CB-1:0] fdi_cred_released,
    output logic [FDI_NCL-1:0] fdi_tx_ready,
    output logic [FDI_NCL-1:0][FDI_CNTW-1:0] fdi_rx_count,
    output logic [FDI_NCL-1:0][FDI_FSLOTS-1:0] fdi_rx_hdr,
    output logic [FDI_NCL-1:0][FDI_FSLOTS-1:0][FDI_SB-1:0] fdi_rx_slot,
    output logic [FDI_NCL-1:0][FDI_CB-1:0] fdi_cred_partner,
    output logic fdi_link_up,
    // rdi: dnb_rdi_if.adapter
    output logic rdi_tx_valid,
    output logic [RDI_RDI_BITS-1:0] rdi_tx_data,
    output dnb_pkg::rdi_req_e rdi_state_req,
    input logic rdi_tx_ready,
    input logic rdi_tx_slot,
    input logic rdi_rx_valid,
    input logic [RDI_RDI_BITS-1:0] rdi_rx_data,
    input dnb_pkg::rdi_state_e rdi_state_sts,
    input logic [1:0] rdi_rate,
    input logic rdi_half_width,
    // sb_tx: dnb_sb_msg_if.src
    output logic sb_tx_valid,
    output dnb_pkg::sb_msg_t sb_tx_msg,
    input logic sb_tx_ready,
    // sb_rx: dnb_sb_msg_if.dst
    input logic sb_rx_valid,
    input dnb_pkg::sb_msg_t sb_rx_msg,
    output logic sb_rx_ready,
    // csr: dnb_csr_if.adapter
    input dnb_pkg::dnb_ctrl_t csr_ctrl,
    output dnb_pkg::lsm_state_e csr_lsm_state,
    output dnb_pkg::fmt_e csr_adp_fmt,
    output logic [7:0] csr_adp_retry_used,
    output logic [CSR_NE-1:0] csr_adp_err,
    output logic [CSR_NC-1:0] csr_adp_cnt,
    output logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] partner_pool_o
);

  dnb_fdi_if #(.CFG(CFG)) fdi ();
  dnb_rdi_if #(.CFG(CFG)) rdi ();
  dnb_sb_msg_if #() sb_tx ();
  dnb_sb_msg_if #() sb_rx ();
  dnb_csr_if #(.CFG(CFG)) csr ();

  assign fdi.tx_valid = fdi_tx_valid;
  assign fdi.tx_hdr = fdi_tx_hdr;
  assign fdi.tx_data = fdi_tx_data;
  assign fdi.tx_lead_count = fdi_tx_lead_count;
  assign fdi.tx_lead = fdi_tx_lead;
  assign fdi.cred_released = fdi_cred_released;
  assign fdi_tx_ready = fdi.tx_ready;
  assign fdi_rx_count = fdi.rx_count;
  assign fdi_rx_hdr = fdi.rx_hdr;
  assign fdi_rx_slot = fdi.rx_slot;
  assign fdi_cred_partner = fdi.cred_partner;
  assign fdi_link_up = fdi.link_up;
  assign rdi_tx_valid = rdi.tx_valid;
  assign rdi_tx_data = rdi.tx_data;
  assign rdi_state_req = rdi.state_req;
  assign rdi.tx_ready = rdi_tx_ready;
  assign rdi.tx_slot = rdi_tx_slot;
  assign rdi.rx_valid = rdi_rx_valid;
  assign rdi.rx_data = rdi_rx_data;
  assign rdi.state_sts = rdi_state_sts;
  assign rdi.rate = rdi_rate;
  assign rdi.half_width = rdi_half_width;
  assign sb_tx_valid = sb_tx.valid;
  assign sb_tx_msg = sb_tx.msg;
  assign sb_tx.ready = sb_tx_ready;
  assign sb_rx.valid = sb_rx_valid;
  assign sb_rx.msg = sb_rx_msg;
  assign sb_rx_ready = sb_rx.ready;
  assign csr.ctrl = csr_ctrl;
  assign csr_lsm_state = csr.lsm_state;
  assign csr_adp_fmt = csr.adp_fmt;
  assign csr_adp_retry_used = csr.adp_retry_used;
  assign csr_adp_err = csr.adp_err;
  assign csr_adp_cnt = csr.adp_cnt;

  dnb_adapter #(
      .CFG(CFG)
  ) u_adapter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .prot_reset_i(prot_reset_i),
      .fdi(fdi),
      .rdi(rdi),
      .sb_tx(sb_tx),
      .sb_rx(sb_rx),
      .csr(csr),
      .partner_pool_o(partner_pool_o)
  );

endmodule
