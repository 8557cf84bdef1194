-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f dv/chk/tech/tech_chk.f
-f rtl/common/common.f
-f dv/chk/common/common_chk.f
dv/tests/common_sync_cells/tb_pulse_sync_bench.sv
dv/tests/common_sync_cells/tb_handshake_sync_bench.sv
dv/tests/common_sync_cells/tb_reset_sync_bench.sv
dv/tests/common_sync_cells/tb_reset_handshake_bench.sv
dv/tests/common_sync_cells/tb_common_sync_cells.sv
