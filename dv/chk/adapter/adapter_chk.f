// Die-to-die adapter checkers and their bind files, simulation and lint only; paths from the
// repository root. Needs rtl/adapter/adapter.f first.
// Level 0: checkers (input-only modules).
dv/chk/adapter/dnb_slot_buffer_chk.sv
dv/chk/adapter/dnb_flit_packer_chk.sv
dv/chk/adapter/dnb_flit_fill_chk.sv
dv/chk/adapter/dnb_flit_unpacker_chk.sv
dv/chk/adapter/dnb_tx_gearbox_chk.sv
dv/chk/adapter/dnb_rx_gearbox_chk.sv
dv/chk/adapter/dnb_lsm_chk.sv
dv/chk/adapter/dnb_retry_tx_chk.sv
dv/chk/adapter/dnb_retry_rx_chk.sv
dv/chk/adapter/dnb_retry_buf_chk.sv
dv/chk/adapter/dnb_crc_gen_chk.sv
dv/chk/adapter/dnb_crc_check_chk.sv
dv/chk/adapter/dnb_adapter_chk.sv
// Level 1: binds last; they name the checkers above.
dv/chk/adapter/dnb_adapter_bind.sv
dv/chk/adapter/dnb_retry_bind.sv
