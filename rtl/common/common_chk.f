// Common cell checkers and their bind file, simulation only. Needs common.f first.
rtl/common/dnb_reset_sync_chk.sv
rtl/common/dnb_pulse_sync_chk.sv
rtl/common/dnb_handshake_sync_chk.sv
rtl/common/dnb_async_fifo_chk.sv
rtl/common/dnb_sync_fifo_chk.sv
rtl/common/dnb_skid_buffer_chk.sv
rtl/common/dnb_wrr_arbiter_chk.sv
rtl/common/dnb_credit_counter_chk.sv
// Binds last: they name the checkers above.
rtl/common/dnb_common_bind.sv
