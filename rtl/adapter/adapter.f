// Die-to-die adapter, synthesis and simulation; paths from the repository root.
// Needs rtl/pkg/pkg.f, rtl/if/if.f, rtl/tech/tech.f and rtl/common/common.f first.
// Level 0: leaf units (no adapter submodules).
rtl/adapter/dnb_crc_core.sv
rtl/adapter/dnb_slot_buffer.sv
rtl/adapter/dnb_retry_buf.sv
rtl/adapter/dnb_tx_gearbox.sv
rtl/adapter/dnb_rx_gearbox.sv
rtl/adapter/dnb_flit_unpacker.sv
rtl/adapter/dnb_lsm.sv
rtl/adapter/dnb_retry_rx.sv
rtl/adapter/dnb_flit_fill.sv
// Level 1: units built on level 0.
rtl/adapter/dnb_crc_gen.sv
rtl/adapter/dnb_crc_check.sv
rtl/adapter/dnb_flit_packer.sv
// Level 2: the retry transmitter (CRC generator and retry buffer inside).
rtl/adapter/dnb_retry_tx.sv
// Level 3: the adapter top.
rtl/adapter/dnb_adapter.sv
