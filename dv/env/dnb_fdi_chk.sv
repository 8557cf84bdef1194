// dnb_fdi_chk: protocol checker of the flit-aware boundary (FDI), bound to dnb_adapter by
// dnb_env_bind. Written from the interface section of the specification and dnb_fdi_if.
//
// Checks, per class, with link_up high: tx_valid holds with stable tx_hdr and tx_data until
// tx_ready; rx_count never exceeds FLIT_SLOTS (slots above it are don't-care); cred_released
// and cred_partner (cumulative counts modulo 4096) never step by more than the receive pool
// (CREDIT_SLOTS) in one cycle while the link is up, which a wrapped or decreasing count would
// do (both restart at zero with the pools after a link loss).
// Every signal is known (no X) out of reset. A link_up fall ends any pending handshake.
// Latency and handshakes: none; input-only module.
module dnb_fdi_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned BEAT_BITS = CFG.AXI_DATA_BITS,
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned SB = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned CB = dnb_cfg_pkg::CRED_CNT_BITS,
    localparam int unsigned CNTW = $clog2(FSLOTS + 1)
) (
    // Clock and reset of the adapter
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // The FDI signals (monitor view)
    input logic [NCL-1:0]                        tx_valid,
    input logic [NCL-1:0]                        tx_ready,
    input logic [NCL-1:0]                        tx_hdr,
    input logic [NCL-1:0][BEAT_BITS-1:0]         tx_data,
    input logic [NCL-1:0][     CNTW-1:0]         rx_count,
    input logic [NCL-1:0][   FSLOTS-1:0]         rx_hdr,
    input logic [NCL-1:0][   FSLOTS-1:0][SB-1:0] rx_slot,
    input logic [NCL-1:0][       CB-1:0]         cred_released,
    input logic [NCL-1:0][       CB-1:0]         cred_partner,
    input logic                                  link_up
);

  localparam logic [CB-1:0] MaxStep = CB'(CFG.CREDIT_SLOTS);

  for (genvar c = 0; c < NCL; c++) begin : g_class
    a_tx_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (link_up && tx_valid[c] && !tx_ready[c]) ##1 link_up |->
        tx_valid[c] && $stable(
        tx_hdr[c]
    ) && $stable(
        tx_data[c]
    ))
    else $error("dnb_fdi_chk: class %0d tx item dropped or changed before tx_ready", c);

    a_tx_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        tx_valid[c]
    ) && !$isunknown(
        tx_ready[c]
    ) && (!tx_valid[c] || !$isunknown(
        tx_hdr[c]
    )))
    else $error("dnb_fdi_chk: class %0d tx handshake unknown", c);

    a_rx_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        rx_count[c]
    ) && (rx_count[c] <= CNTW'(FSLOTS)))
    else $error("dnb_fdi_chk: class %0d rx_count %0d above FLIT_SLOTS", c, rx_count[c]);

    a_released_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        link_up
    ) && link_up |-> (CB'(cred_released[c] - $past(
        cred_released[c]
    )) <= MaxStep))
    else $error("dnb_fdi_chk: class %0d cred_released stepped back or too far", c);

    a_partner_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        link_up
    ) && link_up |-> (CB'(cred_partner[c] - $past(
        cred_partner[c]
    )) <= MaxStep))
    else $error("dnb_fdi_chk: class %0d cred_partner stepped back or too far", c);
  end

  a_link_up_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(link_up))
  else $error("dnb_fdi_chk: link_up unknown");

  logic unused;
  assign unused = ^{rx_slot, rx_hdr};

endmodule
