// Common cells, synthesis and simulation. Needs rtl/tech/tech.f first.
// Level 1: cells built on the technology wrappers only.
rtl/common/dnb_reset_sync.sv
rtl/common/dnb_reset_handshake.sv
rtl/common/dnb_pulse_sync.sv
rtl/common/dnb_handshake_sync.sv
rtl/common/dnb_req_rsp_sync.sv
rtl/common/dnb_async_fifo.sv
// Level 0: cells without submodules.
rtl/common/dnb_sync_fifo.sv
rtl/common/dnb_skid_buffer.sv
rtl/common/dnb_reg_slice.sv
rtl/common/dnb_wrr_arbiter.sv
rtl/common/dnb_credit_counter.sv
rtl/common/dnb_replica_reg.sv
