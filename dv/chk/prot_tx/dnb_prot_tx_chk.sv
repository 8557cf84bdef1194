// dnb_prot_tx_chk: assertions for dnb_prot_tx, bound from dnb_prot_tx_bind.
//
// Checks: on each FDI class, tx_valid holds with stable tx_hdr, tx_data, tx_lead_count and
//   tx_lead until tx_ready while the link is up (link loss withdraws the item: the partner's
//   pools are flushed); a header item has no lead slots and a beat item at most its class's
//   maximum (REQ three, RSP and STREAM one); the
//   manager-port ready outputs and the stream ready are known out of reset; a tracker
//   allocation is requested only with a known ID.
// Latency and handshakes: none; input-only module.
module dnb_prot_tx_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned DW = CFG.AXI_DATA_BITS
) (
    // Link clock side
    input logic clk_l_i,
    input logic rst_l_ni,
    input logic link_up,
    input logic [NCL-1:0] tx_valid,
    input logic [NCL-1:0] tx_ready,
    input logic [NCL-1:0] tx_hdr,
    input logic [NCL-1:0][DW-1:0] tx_data,
    input logic [NCL-1:0][dnb_pkg::LEAD_COUNT_BITS-1:0] tx_lead_count,
    input logic [NCL-1:0][dnb_pkg::MAX_LEAD_SLOTS-1:0][dnb_cfg_pkg::SLOT_BITS-1:0] tx_lead,
    // AXI clock side
    input logic clk_a_i,
    input logic rst_a_ni,
    input logic aw_ready,
    input logic w_ready,
    input logic ar_ready,
    input logic b_ready,
    input logic r_ready,
    input logic t_ready,
    input logic wr_alloc_valid,
    input logic [CFG.AXI_ID_BITS-1:0] wr_alloc_id,
    input logic rd_alloc_valid,
    input logic [CFG.AXI_ID_BITS-1:0] rd_alloc_id
);

  for (genvar c = 0; c < NCL; c++) begin : g_class
    a_fdi_tx_stable :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni)
      tx_valid[c] && !tx_ready[c] && link_up |=>
        !link_up || (tx_valid[c] && $stable(
        tx_hdr[c]
    ) && $stable(
        tx_data[c]
    ) && $stable(
        tx_lead_count[c]
    ) && $stable(
        tx_lead[c]
    )))
    else $error("dnb_prot_tx: FDI class %0d tx_valid dropped or payload changed before ready", c);

    a_fdi_lead_count :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni)
      tx_valid[c] |-> (tx_hdr[c] ? (tx_lead_count[c] == '0) :
                       (int'(tx_lead_count[c]) <= int'(dnb_pkg::class_lead_slots_cfg(
        CFG, c
    )))))
    else $error("dnb_prot_tx: FDI class %0d item with %0d lead slots", c, tx_lead_count[c]);
  end

  a_ready_known :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni) !$isunknown(
      {aw_ready, w_ready, ar_ready, b_ready, r_ready, t_ready}
  ))
  else $error("dnb_prot_tx: an AXI ready output is unknown");

  a_alloc_id_known :
  assert property (@(posedge clk_a_i) disable iff (!rst_a_ni) (wr_alloc_valid -> !$isunknown(
      wr_alloc_id
  )) && (rd_alloc_valid -> !$isunknown(
      rd_alloc_id
  )))
  else $error("dnb_prot_tx: tracker allocation with an unknown ID");

endmodule
