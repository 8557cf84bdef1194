// dnb_prot_tx_chk: assertions for dnb_prot_tx, bound from dnb_prot_tx_bind.
//
// Checks: on each FDI class, tx_valid holds with stable tx_hdr and tx_data until tx_ready while
//   the link is up (link loss withdraws the item: the partner's pools are flushed); the
//   manager-port ready outputs and the stream ready are known out of reset; a tracker
//   allocation is requested only with a known ID.
// Latency and handshakes: none; input-only module.
module dnb_prot_tx_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned DW = CFG.AXI_DATA_BITS
) (
    // Link clock side
    input logic                               clk_l_i,
    input logic                               rst_l_ni,
    input logic                               link_up,
    input logic [            NCL-1:0]         tx_valid,
    input logic [            NCL-1:0]         tx_ready,
    input logic [            NCL-1:0]         tx_hdr,
    input logic [            NCL-1:0][DW-1:0] tx_data,
    // AXI clock side
    input logic                               clk_a_i,
    input logic                               rst_a_ni,
    input logic                               aw_ready,
    input logic                               w_ready,
    input logic                               ar_ready,
    input logic                               b_ready,
    input logic                               r_ready,
    input logic                               t_ready,
    input logic                               wr_alloc_valid,
    input logic [CFG.AXI_ID_BITS-1:0]         wr_alloc_id,
    input logic                               rd_alloc_valid,
    input logic [CFG.AXI_ID_BITS-1:0]         rd_alloc_id
);

  for (genvar c = 0; c < NCL; c++) begin : g_class
    a_fdi_tx_stable :
    assert property (@(posedge clk_l_i) disable iff (!rst_l_ni)
      tx_valid[c] && !tx_ready[c] && link_up |=>
        !link_up || (tx_valid[c] && $stable(
        tx_hdr[c]
    ) && $stable(
        tx_data[c]
    )))
    else $error("dnb_prot_tx: FDI class %0d tx_valid dropped or payload changed before ready", c);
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
