// dnb_prot_rx_syn_top: synthesis top of the protocol RX bridge (dnb_prot_rx),
// for its layout alone (make pnr PNR_UNITS=prot_rx).
// Kept with the unit: a change of its ports or interfaces is made here too. Flat ports,
// one per signal of each interface port's modport, named <port>_<signal>; no logic besides
// the unit: latency and handshakes are the unit's.
module dnb_prot_rx_syn_top #(
    parameter string CONFIG = "RFCTL",
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG),
    localparam int unsigned S_AXI_ID_BITS = CFG.AXI_ID_BITS,
    localparam int unsigned S_AXI_ADDR_BITS = CFG.AXI_ADDR_BITS,
    localparam int unsigned S_AXI_DATA_BITS = CFG.AXI_DATA_BITS,
    localparam int unsigned M_AXI_ID_BITS = dnb_cfg_pkg::tag_bits(CFG),
    localparam int unsigned M_AXI_ADDR_BITS = CFG.AXI_ADDR_BITS,
    localparam int unsigned M_AXI_DATA_BITS = CFG.AXI_DATA_BITS,
    localparam int unsigned M_AXI_STRB_BITS = M_AXI_DATA_BITS / 8,
    localparam int unsigned M_AXIS_DATA_BITS = CFG.STREAM_DATA_BITS,
    localparam int unsigned M_AXIS_DEST_BITS = CFG.STREAM_DEST_BITS,
    localparam int unsigned M_AXIS_USER_BITS = CFG.STREAM_USER_BITS,
    localparam int unsigned FDI_NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned FDI_FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned FDI_SB = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned FDI_CB = dnb_cfg_pkg::CRED_CNT_BITS,
    localparam int unsigned FDI_CNTW = $clog2(FDI_FSLOTS + 1),
    localparam int unsigned TRK_IDW = CFG.AXI_ID_BITS,
    localparam int unsigned TRK_TW = dnb_cfg_pkg::tag_bits(CFG)
) (
    input logic clk_a_i,
    input logic rst_a_ni,
    input logic clk_l_i,
    input logic rst_l_ni,
    // s_axi: dnb_axi_if.sub_rsp
    output logic [S_AXI_ID_BITS-1:0] s_axi_b_id,
    output logic [1:0] s_axi_b_resp,
    output logic s_axi_b_valid,
    output logic [S_AXI_ID_BITS-1:0] s_axi_r_id,
    output logic [S_AXI_DATA_BITS-1:0] s_axi_r_data,
    output logic [1:0] s_axi_r_resp,
    output logic s_axi_r_last,
    output logic s_axi_r_valid,
    input logic s_axi_b_ready,
    input logic s_axi_r_ready,
    // m_axi: dnb_axi_if.mgr_req
    output logic [M_AXI_ID_BITS-1:0] m_axi_aw_id,
    output logic [M_AXI_ADDR_BITS-1:0] m_axi_aw_addr,
    output logic [7:0] m_axi_aw_len,
    output logic [2:0] m_axi_aw_size,
    output logic [1:0] m_axi_aw_burst,
    output logic m_axi_aw_lock,
    output logic [3:0] m_axi_aw_cache,
    output logic [2:0] m_axi_aw_prot,
    output logic [3:0] m_axi_aw_qos,
    output logic [3:0] m_axi_aw_region,
    output logic m_axi_aw_valid,
    output logic [M_AXI_DATA_BITS-1:0] m_axi_w_data,
    output logic [M_AXI_STRB_BITS-1:0] m_axi_w_strb,
    output logic m_axi_w_last,
    output logic m_axi_w_valid,
    output logic [M_AXI_ID_BITS-1:0] m_axi_ar_id,
    output logic [M_AXI_ADDR_BITS-1:0] m_axi_ar_addr,
    output logic [7:0] m_axi_ar_len,
    output logic [2:0] m_axi_ar_size,
    output logic [1:0] m_axi_ar_burst,
    output logic m_axi_ar_lock,
    output logic [3:0] m_axi_ar_cache,
    output logic [2:0] m_axi_ar_prot,
    output logic [3:0] m_axi_ar_qos,
    output logic [3:0] m_axi_ar_region,
    output logic m_axi_ar_valid,
    input logic m_axi_aw_ready,
    input logic m_axi_w_ready,
    input logic m_axi_ar_ready,
    // m_axis: dnb_axis_if.src
    output logic [M_AXIS_DATA_BITS-1:0] m_axis_t_data,
    output logic [M_AXIS_DATA_BITS/8-1:0] m_axis_t_keep,
    output logic m_axis_t_last,
    output logic [M_AXIS_DEST_BITS-1:0] m_axis_t_dest,
    output logic [M_AXIS_USER_BITS-1:0] m_axis_t_user,
    output logic m_axis_t_valid,
    input logic m_axis_t_ready,
    // fdi: dnb_fdi_if.rx_bridge
    input logic [FDI_NCL-1:0][FDI_CNTW-1:0] fdi_rx_count,
    input logic [FDI_NCL-1:0][FDI_FSLOTS-1:0] fdi_rx_hdr,
    input logic [FDI_NCL-1:0][FDI_FSLOTS-1:0][FDI_SB-1:0] fdi_rx_slot,
    input logic fdi_link_up,
    output logic [FDI_NCL-1:0][FDI_CB-1:0] fdi_cred_released,
    // trk: dnb_trk_if.rx_bridge
    output logic trk_wr_done,
    output logic [TRK_TW-1:0] trk_wr_done_tag,
    output logic trk_rd_beat,
    output logic [TRK_TW-1:0] trk_rd_beat_tag,
    output logic trk_rd_drain_ready,
    output logic trk_wr_drain_ready,
    input logic [TRK_IDW-1:0] trk_wr_done_id,
    input logic [TRK_IDW-1:0] trk_rd_beat_id,
    input logic trk_rd_beat_last,
    input logic trk_rd_drain_valid,
    input logic [TRK_IDW-1:0] trk_rd_drain_id,
    input logic [8:0] trk_rd_drain_beats,
    input logic trk_wr_drain_valid,
    input logic [TRK_IDW-1:0] trk_wr_drain_id,
    input logic trk_drain_empty,
    input logic [7:0] trk_wr_count,
    input logic [7:0] trk_rd_count,
    input logic w_open_i,
    output logic live_o,
    output logic hold_o,
    output logic mgr_aw_o,
    output logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_aw_tag_o,
    output logic mgr_ar_o,
    output logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_ar_tag_o,
    output logic [7:0] wr_outstanding_o,
    output logic [7:0] rd_outstanding_o,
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
      .DATA_BITS(M_AXIS_DATA_BITS),
      .DEST_BITS(M_AXIS_DEST_BITS),
      .USER_BITS(M_AXIS_USER_BITS)
  ) m_axis ();
  dnb_fdi_if #(.CFG(CFG)) fdi ();
  dnb_trk_if #(.CFG(CFG)) trk ();

  assign s_axi_b_id = s_axi.b_id;
  assign s_axi_b_resp = s_axi.b_resp;
  assign s_axi_b_valid = s_axi.b_valid;
  assign s_axi_r_id = s_axi.r_id;
  assign s_axi_r_data = s_axi.r_data;
  assign s_axi_r_resp = s_axi.r_resp;
  assign s_axi_r_last = s_axi.r_last;
  assign s_axi_r_valid = s_axi.r_valid;
  assign s_axi.b_ready = s_axi_b_ready;
  assign s_axi.r_ready = s_axi_r_ready;
  assign m_axi_aw_id = m_axi.aw_id;
  assign m_axi_aw_addr = m_axi.aw_addr;
  assign m_axi_aw_len = m_axi.aw_len;
  assign m_axi_aw_size = m_axi.aw_size;
  assign m_axi_aw_burst = m_axi.aw_burst;
  assign m_axi_aw_lock = m_axi.aw_lock;
  assign m_axi_aw_cache = m_axi.aw_cache;
  assign m_axi_aw_prot = m_axi.aw_prot;
  assign m_axi_aw_qos = m_axi.aw_qos;
  assign m_axi_aw_region = m_axi.aw_region;
  assign m_axi_aw_valid = m_axi.aw_valid;
  assign m_axi_w_data = m_axi.w_data;
  assign m_axi_w_strb = m_axi.w_strb;
  assign m_axi_w_last = m_axi.w_last;
  assign m_axi_w_valid = m_axi.w_valid;
  assign m_axi_ar_id = m_axi.ar_id;
  assign m_axi_ar_addr = m_axi.ar_addr;
  assign m_axi_ar_len = m_axi.ar_len;
  assign m_axi_ar_size = m_axi.ar_size;
  assign m_axi_ar_burst = m_axi.ar_burst;
  assign m_axi_ar_lock = m_axi.ar_lock;
  assign m_axi_ar_cache = m_axi.ar_cache;
  assign m_axi_ar_prot = m_axi.ar_prot;
  assign m_axi_ar_qos = m_axi.ar_qos;
  assign m_axi_ar_region = m_axi.ar_region;
  assign m_axi_ar_valid = m_axi.ar_valid;
  assign m_axi.aw_ready = m_axi_aw_ready;
  assign m_axi.w_ready = m_axi_w_ready;
  assign m_axi.ar_ready = m_axi_ar_ready;
  assign m_axis_t_data = m_axis.t_data;
  assign m_axis_t_keep = m_axis.t_keep;
  assign m_axis_t_last = m_axis.t_last;
  assign m_axis_t_dest = m_axis.t_dest;
  assign m_axis_t_user = m_axis.t_user;
  assign m_axis_t_valid = m_axis.t_valid;
  assign m_axis.t_ready = m_axis_t_ready;
  assign fdi.rx_count = fdi_rx_count;
  assign fdi.rx_hdr = fdi_rx_hdr;
  assign fdi.rx_slot = fdi_rx_slot;
  assign fdi.link_up = fdi_link_up;
  assign fdi_cred_released = fdi.cred_released;
  assign trk_wr_done = trk.wr_done;
  assign trk_wr_done_tag = trk.wr_done_tag;
  assign trk_rd_beat = trk.rd_beat;
  assign trk_rd_beat_tag = trk.rd_beat_tag;
  assign trk_rd_drain_ready = trk.rd_drain_ready;
  assign trk_wr_drain_ready = trk.wr_drain_ready;
  assign trk.wr_done_id = trk_wr_done_id;
  assign trk.rd_beat_id = trk_rd_beat_id;
  assign trk.rd_beat_last = trk_rd_beat_last;
  assign trk.rd_drain_valid = trk_rd_drain_valid;
  assign trk.rd_drain_id = trk_rd_drain_id;
  assign trk.rd_drain_beats = trk_rd_drain_beats;
  assign trk.wr_drain_valid = trk_wr_drain_valid;
  assign trk.wr_drain_id = trk_wr_drain_id;
  assign trk.drain_empty = trk_drain_empty;
  assign trk.wr_count = trk_wr_count;
  assign trk.rd_count = trk_rd_count;

  dnb_prot_rx #(
      .CFG(CFG)
  ) u_prot_rx (
      .clk_a_i(clk_a_i),
      .rst_a_ni(rst_a_ni),
      .clk_l_i(clk_l_i),
      .rst_l_ni(rst_l_ni),
      .s_axi(s_axi),
      .m_axi(m_axi),
      .m_axis(m_axis),
      .fdi(fdi),
      .trk(trk),
      .w_open_i(w_open_i),
      .live_o(live_o),
      .hold_o(hold_o),
      .mgr_aw_o(mgr_aw_o),
      .mgr_aw_tag_o(mgr_aw_tag_o),
      .mgr_ar_o(mgr_ar_o),
      .mgr_ar_tag_o(mgr_ar_tag_o),
      .wr_outstanding_o(wr_outstanding_o),
      .rd_outstanding_o(rd_outstanding_o),
      .err_o(err_o)
  );

endmodule
