// dnb_fdi_if: flit-aware die-to-die boundary (FDI) between the protocol layer and the adapter,
// in the link clock domain. Three classes (dnb_pkg::class_e: REQ, RSP, STREAM), each with:
//  - transmit: one item per cycle, valid/ready; an item is one header slot (tx_hdr = 1, slot in
//    tx_data[127:0]) or one data beat of BEAT_SLOTS slots (tx_hdr = 0) led by tx_lead_count
//    header slots (tx_lead[0] first, at most MAX_LEAD_SLOTS; zero keeps the plain beat item).
//    Valid holds, with stable payload, until ready. The protocol layer sends an item only when
//    it holds credits for all its slots.
//  - receive: up to FLIT_SLOTS slots per cycle, compacted to rx_slot[0 .. rx_count-1] in class
//    order, with rx_hdr marking header slots. No backpressure: credits bound the occupancy.
//  - credits: cred_released, the protocol RX bridge's cumulative freed-slot count per class
//    (modulo 4096), and cred_partner, the latest such count received from the partner.
// link_up is high while the adapter's link state is ACTIVE, L1 or RETRAIN (the logical link
// holds); its fall means the link was lost and every outstanding request must be completed.
interface dnb_fdi_if #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned NCL = dnb_pkg::NUM_CLASSES;
  localparam int unsigned BEAT_BITS = CFG.AXI_DATA_BITS;
  localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG);
  localparam int unsigned SB = dnb_cfg_pkg::SLOT_BITS;
  localparam int unsigned CB = dnb_cfg_pkg::CRED_CNT_BITS;
  localparam int unsigned CNTW = $clog2(FSLOTS + 1);
  localparam int unsigned ML = dnb_pkg::MAX_LEAD_SLOTS;
  localparam int unsigned LW = dnb_pkg::LEAD_COUNT_BITS;

  // Transmit, protocol layer to adapter.
  logic [NCL-1:0]                        tx_valid;
  logic [NCL-1:0]                        tx_ready;
  logic [NCL-1:0]                        tx_hdr;
  logic [NCL-1:0][BEAT_BITS-1:0]         tx_data;
  logic [NCL-1:0][       LW-1:0]         tx_lead_count;
  logic [NCL-1:0][       ML-1:0][SB-1:0] tx_lead;
  // Receive, adapter to protocol layer.
  logic [NCL-1:0][     CNTW-1:0]         rx_count;
  logic [NCL-1:0][   FSLOTS-1:0]         rx_hdr;
  logic [NCL-1:0][   FSLOTS-1:0][SB-1:0] rx_slot;
  // Credits.
  logic [NCL-1:0][       CB-1:0]         cred_released;
  logic [NCL-1:0][       CB-1:0]         cred_partner;
  // Link status.
  logic                                  link_up;

  modport adapter(
      input tx_valid, tx_hdr, tx_data, tx_lead_count, tx_lead, cred_released,
      output tx_ready, rx_count, rx_hdr, rx_slot, cred_partner, link_up
  );
  // Inside the adapter: the packer's transmit side and the unpacker's receive side, each with
  // only the signals it drives as outputs (a unit given the whole adapter modport would leave
  // the other unit's outputs undriven in a hierarchical synthesis).
  modport adapter_tx(
      input tx_valid, tx_hdr, tx_data, tx_lead_count, tx_lead, cred_released,
      output tx_ready
  );
  modport adapter_rx(output rx_count, rx_hdr, rx_slot, cred_partner);
  modport tx_bridge(
      output tx_valid, tx_hdr, tx_data, tx_lead_count, tx_lead,
      input tx_ready, cred_partner, link_up
  );
  modport rx_bridge(input rx_count, rx_hdr, rx_slot, link_up, output cred_released);
  modport monitor(
      input tx_valid, tx_ready, tx_hdr, tx_data, tx_lead_count, tx_lead, rx_count, rx_hdr,
      input rx_slot, cred_released, cred_partner, link_up
  );
endinterface
