-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f dv/chk/tech/tech_chk.f
-f rtl/common/common.f
-f dv/chk/common/common_chk.f
dv/tests/common_sync_fifo/tb_sync_fifo_bench.sv
dv/tests/common_sync_fifo/tb_common_sync_fifo.sv
