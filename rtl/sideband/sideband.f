// Sideband controller, synthesis and simulation. Needs rtl/pkg, rtl/if (dnb_sb_msg_if,
// dnb_fe_if, dnb_csr_if) and rtl/common/common.f first.
// Level 0: modules without submodules of this unit.
rtl/sideband/dnb_sb_crc8.sv
// Level 1: packet engines.
rtl/sideband/dnb_sb_tx_engine.sv
rtl/sideband/dnb_sb_rx_engine.sv
// Level 2: unit top (queues and crossings from the common cells).
rtl/sideband/dnb_sb_ctrl.sv
