// dnb_prot_tx_syn_top: synthesis top of the protocol TX bridge (dnb_prot_tx),
// for its layout alone (make pnr PNR_UNITS=prot_tx).
// Kept with the unit: a change of its ports or interfaces is made here too. Flat ports,
// one per signal of each interface port's modport, named <port>_<signal>; no logic besides
// the unit: latency and handshakes are the unit's.
module dnb_prot_tx_syn_top #(
    parameter string CONFIG = "RFCTL",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned S_AXI_ID_BITS = CFG.AXI_ID_BITS,
    localparam int unsigned S_AXI_ADDR_BITS = CFG.AXI_ADDR_BITS,
    localparam int unsigned S_AXI_DATA_BITS = CFG.AXI_DATA_BITS,
    localparam int unsigned S_AXI_STRB_BITS = S_AXI_DATA_BITS / 8,
    localparam int unsigned M_AXI_ID_BITS = dnb_cfg_pkg::tag_bits(CFG),
    localparam int unsigned M_AXI_ADDR_BITS = CFG.AXI_ADDR_BITS,
    localparam int unsigned M_AXI_DATA_BITS = CFG.AXI_DATA_BITS,
    localparam int unsigned S_AXIS_DATA_BITS = CFG.STREAM_DATA_BITS,
    localparam int unsigned S_AXIS_DEST_BITS = CFG.STREAM_DEST_BITS,
    localparam int unsigned S_AXIS_USER_BITS = CFG.STREAM_USER_BITS,
    localparam int unsigned FDI_NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned FDI_BEAT_BITS = CFG.AXI_DATA_BITS,
    localparam int unsigned FDI_SB = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned FDI_CB = dnb_cfg_pkg::CRED_CNT_BITS,
    localparam int unsigned FDI_ML = dnb_pkg::MAX_LEAD_SLOTS,
    localparam int unsigned FDI_LW = dnb_pkg::LEAD_COUNT_BITS,
    localparam int unsigned TRK_IDW = CFG.AXI_ID_BITS,
    localparam int unsigned TRK_TW = dnb_cfg_pkg::tag_bits(CFG)
) (
    input logic clk_a_i,
    input logic rst_a_ni,
    input logic clk_l_i,
    input logic rst_l_ni,
    // s_axi: dnb_axi_if.sub_req
    input logic [S_AXI_ID_BITS-1:0] s_axi_aw_id,
    input logic [S_AXI_ADDR_BITS-1:0] s_axi_aw_addr,
    input logic [7:0] s_axi_aw_len,
    input logic [2:0] s_axi_aw_size,
    input logic [1:0] s_axi_aw_burst,
    input logic s_axi_aw_lock,
    input logic [3:0] s_axi_aw_cache,
    input logic [2:0] s_axi_aw_prot,
    input logic [3:0] s_axi_aw_qos,
    input logic [3:0] s_axi_aw_region,
    input logic s_axi_aw_valid,
    input logic [S_AXI_DATA_BITS-1:0] s_axi_w_data,
    input logic [S_AXI_STRB_BITS-1:0] s_axi_w_strb,
    input logic s_axi_w_last,
    input logic s_axi_w_valid,
    input logic [S_AXI_ID_BITS-1:0] s_axi_ar_id,
    input logic [S_AXI_ADDR_BITS-1:0] s_axi_ar_addr,
    input logic [7:0] s_axi_ar_len,
    input logic [2:0] s_axi_ar_size,
    input logic [1:0] s_axi_ar_burst,
    input logic s_axi_ar_lock,
    input logic [3:0] s_axi_ar_cache,
    input logic [2:0] s_axi_ar_prot,
    input logic [3:0] s_axi_ar_qos,
    input logic [3:0] s_axi_ar_region,
    input logic s_axi_ar_valid,
    output logic s_axi_aw_ready,
    output logic s_axi_w_ready,
    output logic s_axi_ar_ready,
    // m_axi: dnb_axi_if.mgr_rsp
    input logic [M_AXI_ID_BITS-1:0] m_axi_b_id,
    input logic [1:0] m_axi_b_resp,
    input logic m_axi_b_valid,
    input logic [M_AXI_ID_BITS-1:0] m_axi_r_id,
    input logic [M_AXI_DATA_BITS-1:0] m_axi_r_data,
    input logic [1:0] m_axi_r_resp,
    input logic m_axi_r_last,
    input logic m_axi_r_valid,
    output logic m_axi_b_ready,
    output logic m_axi_r_ready,
    // s_axis: dnb_axis_if.dst
    input logic [S_AXIS_DATA_BITS-1:0] s_axis_t_data,
    input logic [S_AXIS_DATA_BITS/8-1:0] s_axis_t_keep,
    input logic s_axis_t_last,
    input logic [S_AXIS_DEST_BITS-1:0] s_axis_t_dest,
    input logic [S_AXIS_USER_BITS-1:0] s_axis_t_user,
    input logic s_axis_t_valid,
    output logic s_axis_t_ready,
    // fdi: dnb_fdi_if.tx_bridge
    output logic [FDI_NCL-1:0] fdi_tx_valid,
    output logic [FDI_NCL-1:0] fdi_tx_hdr,
    output logic [FDI_NCL-1:0][FDI_BEAT_BITS-1:0] fdi_tx_data,
    output logic [FDI_NCL-1:0][FDI_LW-1:0] fdi_tx_lead_count,
    output logic [FDI_NCL-1:0][FDI_ML-1:0][FDI_SB-1:0] fdi_tx_lead,
    input logic [FDI_NCL-1:0] fdi_tx_ready,
    input logic [FDI_NCL-1:0][FDI_CB-1:0] fdi_cred_partner,
    input logic fdi_link_up,
    // trk: dnb_trk_if.tx_bridge
    output logic trk_wr_alloc_valid,
    output logic [TRK_IDW-1:0] trk_wr_alloc_id,
    output logic trk_wr_alloc_lock,
    output logic trk_rd_alloc_valid,
    output logic [TRK_IDW-1:0] trk_rd_alloc_id,
    output logic trk_rd_alloc_lock,
    output logic [7:0] trk_rd_alloc_len,
    input logic trk_wr_alloc_ready,
    input logic trk_wr_alloc_done,
    input logic [TRK_TW-1:0] trk_wr_alloc_tag,
    input logic trk_rd_alloc_ready,
    input logic trk_rd_alloc_done,
    input logic [TRK_TW-1:0] trk_rd_alloc_tag,
    input logic trk_rd_alloc_excl,
    input logic live_i,
    input logic hold_i,
    output logic w_open_o,
    input logic mgr_aw_i,
    input logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_aw_tag_i,
    input logic mgr_ar_i,
    input logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_ar_tag_i,
    input logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] partner_pool_i,
    output logic [dnb_pkg::NUM_ERR-1:0] err_o
);

  dnb_axi_if #(
      .ID_BITS  (S_AXI_ID_BITS),
      .ADDR_BITS(S_AXI_ADDR_BITS),
      .DATA_BITS(S_AXI_DATA_BITS)
  ) s_axi ();
  dnb_axi_if #(
      .ID_BITS  (M_AXI_ID_BITS),
      .ADDR_BITS(M_AXI_ADDR_BITS),
      .DATA_BITS(M_AXI_DATA_BITS)
  ) m_axi ();
  dnb_axis_if #(
      .DATA_BITS(S_AXIS_DATA_BITS),
      .DEST_BITS(S_AXIS_DEST_BITS),
      .USER_BITS(S_AXIS_USER_BITS)
  ) s_axis ();
  dnb_fdi_if #(.CFG(CFG)) fdi ();
  dnb_trk_if #(.CFG(CFG)) trk ();

  assign s_axi.aw_id = s_axi_aw_id;
  assign s_axi.aw_addr = s_axi_aw_addr;
  assign s_axi.aw_len = s_axi_aw_len;
  assign s_axi.aw_size = s_axi_aw_size;
  assign s_axi.aw_burst = s_axi_aw_burst;
  assign s_axi.aw_lock = s_axi_aw_lock;
  assign s_axi.aw_cache = s_axi_aw_cache;
  assign s_axi.aw_prot = s_axi_aw_prot;
  assign s_axi.aw_qos = s_axi_aw_qos;
  assign s_axi.aw_region = s_axi_aw_region;
  assign s_axi.aw_valid = s_axi_aw_valid;
  assign s_axi.w_data = s_axi_w_data;
  assign s_axi.w_strb = s_axi_w_strb;
  assign s_axi.w_last = s_axi_w_last;
  assign s_axi.w_valid = s_axi_w_valid;
  assign s_axi.ar_id = s_axi_ar_id;
  assign s_axi.ar_addr = s_axi_ar_addr;
  assign s_axi.ar_len = s_axi_ar_len;
  assign s_axi.ar_size = s_axi_ar_size;
  assign s_axi.ar_burst = s_axi_ar_burst;
  assign s_axi.ar_lock = s_axi_ar_lock;
  assign s_axi.ar_cache = s_axi_ar_cache;
  assign s_axi.ar_prot = s_axi_ar_prot;
  assign s_axi.ar_qos = s_axi_ar_qos;
  assign s_axi.ar_region = s_axi_ar_region;
  assign s_axi.ar_valid = s_axi_ar_valid;
  assign s_axi_aw_ready = s_axi.aw_ready;
  assign s_axi_w_ready = s_axi.w_ready;
  assign s_axi_ar_ready = s_axi.ar_ready;
  assign m_axi.b_id = m_axi_b_id;
  assign m_axi.b_resp = m_axi_b_resp;
  assign m_axi.b_valid = m_axi_b_valid;
  assign m_axi.r_id = m_axi_r_id;
  assign m_axi.r_data = m_axi_r_data;
  assign m_axi.r_resp = m_axi_r_resp;
  assign m_axi.r_last = m_axi_r_last;
  assign m_axi.r_valid = m_axi_r_valid;
  assign m_axi_b_ready = m_axi.b_ready;
  assign m_axi_r_ready = m_axi.r_ready;
  assign s_axis.t_data = s_axis_t_data;
  assign s_axis.t_keep = s_axis_t_keep;
  assign s_axis.t_last = s_axis_t_last;
  assign s_axis.t_dest = s_axis_t_dest;
  assign s_axis.t_user = s_axis_t_user;
  assign s_axis.t_valid = s_axis_t_valid;
  assign s_axis_t_ready = s_axis.t_ready;
  assign fdi_tx_valid = fdi.tx_valid;
  assign fdi_tx_hdr = fdi.tx_hdr;
  assign fdi_tx_data = fdi.tx_data;
  assign fdi_tx_lead_count = fdi.tx_lead_count;
  assign fdi_tx_lead = fdi.tx_lead;
  assign fdi.tx_ready = fdi_tx_ready;
  assign fdi.cred_partner = fdi_cred_partner;
  assign fdi.link_up = fdi_link_up;
  assign trk_wr_alloc_valid = trk.wr_alloc_valid;
  assign trk_wr_alloc_id = trk.wr_alloc_id;
  assign trk_wr_alloc_lock = trk.wr_alloc_lock;
  assign trk_rd_alloc_valid = trk.rd_alloc_valid;
  assign trk_rd_alloc_id = trk.rd_alloc_id;
  assign trk_rd_alloc_lock = trk.rd_alloc_lock;
  assign trk_rd_alloc_len = trk.rd_alloc_len;
  assign trk.wr_alloc_ready = trk_wr_alloc_ready;
  assign trk.wr_alloc_done = trk_wr_alloc_done;
  assign trk.wr_alloc_tag = trk_wr_alloc_tag;
  assign trk.rd_alloc_ready = trk_rd_alloc_ready;
  assign trk.rd_alloc_done = trk_rd_alloc_done;
  assign trk.rd_alloc_tag = trk_rd_alloc_tag;
  assign trk.rd_alloc_excl = trk_rd_alloc_excl;

  dnb_prot_tx #(
      .CFG(CFG)
  ) u_prot_tx (
      .clk_a_i(clk_a_i),
      .rst_a_ni(rst_a_ni),
      .clk_l_i(clk_l_i),
      .rst_l_ni(rst_l_ni),
      .s_axi(s_axi),
      .m_axi(m_axi),
      .s_axis(s_axis),
      .fdi(fdi),
      .trk(trk),
      .live_i(live_i),
      .hold_i(hold_i),
      .w_open_o(w_open_o),
      .mgr_aw_i(mgr_aw_i),
      .mgr_aw_tag_i(mgr_aw_tag_i),
      .mgr_ar_i(mgr_ar_i),
      .mgr_ar_tag_i(mgr_ar_tag_i),
      .partner_pool_i(partner_pool_i),
      .err_o(err_o)
  );

endmodule
