// dnb_prot_tx: protocol TX bridge. AXI4 subordinate requests (AW, W, AR), the local SoC's
// responses on the AXI4 manager port (B, R) and the AXI4-Stream input become items of the
// three FDI classes (REQ, RSP, STREAM), sent only with the partner's credits (B: no credit).
//
// Structure: dnb_prot_tx_axi (REQ), dnb_prot_tx_rsp (RSP) and dnb_prot_tx_stream (STREAM) in
//   aclk; dnb_prot_tx_gate in lclk (asynchronous FIFO, credit counter and credit gate per
//   class, and a FIFO of its own for B items). Tags come from the tracker (trk); live_i and
//   hold_i come from the RX bridge, which owns the link-loss drain; w_open_o tells it when
//   tracked writes owe W beats; mgr_*_i report the manager-port requests the RX bridge has
//   accepted, so that responses to requests from before a link loss are discarded even after
//   the link is back (live_i || hold_i is the RX bridge's link state that bounds them).
// Latency: AXI handshake to fdi.tx_valid about 6 to 7 link cycles (input register, grouping or
//   W stage, asynchronous FIFO of 3 to 4 cycles, credit gate output register).
// Throughput: one item per class per cycle: a beat item carries its message header (AW, R, SH)
//   and its WS strobe slots as lead slots, so one W, R or stream beat per cycle.
// Handshakes: valid/ready on every channel; see each submodule.
// Clocks: clk_a_i/rst_a_ni (aclk), clk_l_i/rst_l_ni (lclk), resets already synchronized to
//   their clocks and asserted together.
module dnb_prot_tx #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) (
    // AXI clock and reset
    input logic clk_a_i,
    input logic rst_a_ni,
    // Link clock and reset
    input logic clk_l_i,
    input logic rst_l_ni,
    // AXI4 subordinate port: requests from the local SoC
    dnb_axi_if.sub_req s_axi,
    // AXI4 manager port: the local SoC's responses to the partner's requests
    dnb_axi_if.mgr_rsp m_axi,
    // AXI4-Stream input
    dnb_axis_if.dst s_axis,
    // FDI transmit side
    dnb_fdi_if.tx_bridge fdi,
    // Tracker allocation
    dnb_trk_if.tx_bridge trk,
    // Link state from the RX bridge (aclk): requests go to the link; hold new requests
    input logic live_i,
    input logic hold_i,
    // To the RX bridge (aclk): writes held by the tracker still owe W beats
    output logic w_open_o,
    // From the RX bridge (aclk): manager-port AW and AR accepted, with their tags
    input logic mgr_aw_i,
    input logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_aw_tag_i,
    input logic mgr_ar_i,
    input logic [dnb_cfg_pkg::tag_bits(CFG)-1:0] mgr_ar_tag_i,
    // The partner's receive pool per class (lclk, slots; from the adapter's parameter
    // exchange, constant while fdi.link_up): the credit gate never uses more than it
    input  logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] partner_pool_i =
        {dnb_pkg::NUM_CLASSES{dnb_cfg_pkg::CRED_CNT_BITS'(CFG.CREDIT_SLOTS)}},
    // Error events (lclk, one-cycle pulses, bit = dnb_pkg::err_code_e)
    output logic [dnb_pkg::NUM_ERR-1:0] err_o
);
  import dnb_pkg::*;
  import dnb_cfg_pkg::*;

  localparam int unsigned NCL = NUM_CLASSES;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  logic [          NCL-1:0]                                     item_valid;
  logic [          NCL-1:0]                                     item_ready;
  logic [          NCL-1:0]                                     item_hdr;
  logic [          NCL-1:0][             DW-1:0]                item_data;
  logic [          NCL-1:0][LEAD_COUNT_BITS-1:0]                item_lead_count;
  logic [          NCL-1:0][ MAX_LEAD_SLOTS-1:0][SLOT_BITS-1:0] item_lead;
  logic [    SLOT_BITS-1:0]                                     rsp_lead;
  logic [    SLOT_BITS-1:0]                                     str_lead;
  logic                                                         err_proto_a;
  logic                                                         link_up_a;
  logic                                                         b_item_valid;
  logic                                                         b_item_ready;
  logic [tag_bits(CFG)-1:0]                                     b_item_tag;
  logic [              1:0]                                     b_item_resp;

  // The RX bridge's synchronized link state: live_i is low while the link is down or its drain
  // runs, hold_i is high while the link is up and the drain runs, so their OR is high exactly
  // while the link is up as the RX bridge's request handler sees it (no second synchronizer
  // that could disagree with it by a cycle).
  assign link_up_a = live_i || hold_i;

  dnb_prot_tx_axi #(
      .CFG(CFG)
  ) u_axi (
      .clk_i            (clk_a_i),
      .rst_ni           (rst_a_ni),
      .live_i           (live_i),
      .hold_i           (hold_i),
      .s_axi            (s_axi),
      .trk              (trk),
      .w_open_o         (w_open_o),
      .item_valid_o     (item_valid[CL_REQ]),
      .item_ready_i     (item_ready[CL_REQ]),
      .item_hdr_o       (item_hdr[CL_REQ]),
      .item_data_o      (item_data[CL_REQ]),
      .item_lead_count_o(item_lead_count[CL_REQ]),
      .item_lead_o      (item_lead[CL_REQ])
  );

  dnb_prot_tx_rsp #(
      .CFG(CFG)
  ) u_rsp (
      .clk_i            (clk_a_i),
      .rst_ni           (rst_a_ni),
      .link_up_i        (link_up_a),
      .mgr_aw_i         (mgr_aw_i),
      .mgr_aw_tag_i     (mgr_aw_tag_i),
      .mgr_ar_i         (mgr_ar_i),
      .mgr_ar_tag_i     (mgr_ar_tag_i),
      .m_axi            (m_axi),
      .b_item_valid_o   (b_item_valid),
      .b_item_ready_i   (b_item_ready),
      .b_item_tag_o     (b_item_tag),
      .b_item_resp_o    (b_item_resp),
      .item_valid_o     (item_valid[CL_RSP]),
      .item_ready_i     (item_ready[CL_RSP]),
      .item_hdr_o       (item_hdr[CL_RSP]),
      .item_data_o      (item_data[CL_RSP]),
      .item_lead_count_o(item_lead_count[CL_RSP]),
      .item_lead_o      (rsp_lead)
  );

  dnb_prot_tx_stream #(
      .CFG(CFG)
  ) u_stream (
      .clk_i            (clk_a_i),
      .rst_ni           (rst_a_ni),
      .live_i           (live_i),
      .s_axis           (s_axis),
      .err_proto_o      (err_proto_a),
      .item_valid_o     (item_valid[CL_STR]),
      .item_ready_i     (item_ready[CL_STR]),
      .item_hdr_o       (item_hdr[CL_STR]),
      .item_data_o      (item_data[CL_STR]),
      .item_lead_count_o(item_lead_count[CL_STR]),
      .item_lead_o      (str_lead)
  );

  // RSP and STREAM items carry one lead slot at most (their message header).
  assign item_lead[CL_RSP] = (MAX_LEAD_SLOTS * SLOT_BITS)'(rsp_lead);
  assign item_lead[CL_STR] = (MAX_LEAD_SLOTS * SLOT_BITS)'(str_lead);

  dnb_prot_tx_gate #(
      .CFG(CFG)
  ) u_gate (
      .clk_a_i          (clk_a_i),
      .rst_a_ni         (rst_a_ni),
      .item_valid_i     (item_valid),
      .item_ready_o     (item_ready),
      .item_hdr_i       (item_hdr),
      .item_data_i      (item_data),
      .item_lead_count_i(item_lead_count),
      .item_lead_i      (item_lead),
      .b_valid_i        (b_item_valid),
      .b_ready_o        (b_item_ready),
      .b_tag_i          (b_item_tag),
      .b_resp_i         (b_item_resp),
      .clk_l_i          (clk_l_i),
      .rst_l_ni         (rst_l_ni),
      .partner_pool_i   (partner_pool_i),
      .fdi              (fdi)
  );

  // Error events cross to lclk. An event while the previous one is still crossing is merged
  // with it (the register file logs the code, not the number of events).
  logic err_busy;
  logic err_proto_l;

  dnb_pulse_sync u_err_sync (
      .src_clk_i  (clk_a_i),
      .src_rst_ni (rst_a_ni),
      .src_pulse_i(err_proto_a && !err_busy),
      .src_busy_o (err_busy),
      .dst_clk_i  (clk_l_i),
      .dst_rst_ni (rst_l_ni),
      .dst_pulse_o(err_proto_l)
  );

  always_comb begin
    err_o            = '0;
    err_o[ERR_PROTO] = err_proto_l;
  end

endmodule
