// Common cell checkers and their bind file, simulation only. Needs common.f first.
dv/chk/common/dnb_reset_sync_chk.sv
dv/chk/common/dnb_reset_handshake_chk.sv
dv/chk/common/dnb_pulse_sync_chk.sv
dv/chk/common/dnb_handshake_sync_chk.sv
dv/chk/common/dnb_req_rsp_sync_chk.sv
dv/chk/common/dnb_async_fifo_chk.sv
dv/chk/common/dnb_sync_fifo_chk.sv
dv/chk/common/dnb_in_hold_chk.sv
dv/chk/common/dnb_skid_buffer_chk.sv
dv/chk/common/dnb_reg_slice_chk.sv
dv/chk/common/dnb_wrr_arbiter_chk.sv
dv/chk/common/dnb_credit_counter_chk.sv
dv/chk/common/dnb_replica_reg_chk.sv
// Binds last: they name the checkers above.
dv/chk/common/dnb_common_bind.sv
