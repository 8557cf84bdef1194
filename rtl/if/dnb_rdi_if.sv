// dnb_rdi_if: raw die-to-die boundary (RDI) between the adapter and the logical PHY, link clock.
//  - tx: one chunk of RDI_BYTES per transfer, valid/ready; valid holds with stable data until
//    ready while state_sts is RDI_ACTIVE. The PHY's ready follows the lane cadence (rate) and
//    the width (a half-width link takes a chunk every second lane word) and depends on no
//    adapter signal; out of RDI_ACTIVE it takes no chunk, and an offered one is withdrawn (the
//    retry engine replays it). tx_slot (PHY to adapter, also from registers only): a transfer
//    slot, the cycle in which a chunk offered starts (its first lane word goes out); one with
//    tx_valid low passes empty. With one lane word per chunk every ready cycle is a slot.
//  - rx: one chunk per rx_valid cycle, no backpressure.
//  - state_req: the adapter's request (dnb_pkg::rdi_req_e), a level held until state_sts
//    answers; state_sts: the PHY's state (dnb_pkg::rdi_state_e).
//  - rate and half_width: the trained rate index and width, valid in RDI_ACTIVE.
// The logical PHY uses modport phy_data, the LTSM modport ltsm; modport phy is both together.
interface dnb_rdi_if #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
);
  localparam int unsigned RDI_BITS = 8 * dnb_cfg_pkg::rdi_bytes(CFG);

  logic                               tx_valid;
  logic                               tx_ready;
  logic                               tx_slot;
  logic                [RDI_BITS-1:0] tx_data;
  logic                               rx_valid;
  logic                [RDI_BITS-1:0] rx_data;
  dnb_pkg::rdi_req_e                  state_req;
  dnb_pkg::rdi_state_e                state_sts;
  logic                [         1:0] rate;
  logic                               half_width;

  modport adapter(
      output tx_valid, tx_data, state_req,
      input tx_ready, tx_slot, rx_valid, rx_data, state_sts, rate, half_width
  );
  // Inside the adapter: the TX gearbox, the RX gearbox and the link state manager, each with
  // only the signals it drives as outputs.
  modport adapter_tx(output tx_valid, tx_data, input tx_ready, tx_slot);
  modport adapter_rx(input rx_valid, rx_data, rate, half_width);
  modport adapter_state(output state_req, input state_sts, rate, half_width);
  modport phy(
      input tx_valid, tx_data, state_req,
      output tx_ready, tx_slot, rx_valid, rx_data, state_sts, rate, half_width
  );
  // The logical PHY moves the data; the LTSM answers the state requests.
  modport phy_data(input tx_valid, tx_data, output tx_ready, tx_slot, rx_valid, rx_data);
  modport ltsm(input state_req, output state_sts, rate, half_width);
  modport monitor(
      input tx_valid, tx_ready, tx_slot, tx_data, rx_valid, rx_data, state_req, state_sts, rate,
      half_width
  );
endinterface
