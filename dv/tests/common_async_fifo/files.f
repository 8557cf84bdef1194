-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f dv/chk/tech/tech_chk.f
-f rtl/common/common.f
-f dv/chk/common/common_chk.f
dv/tests/common_async_fifo/tb_async_fifo_bench.sv
dv/tests/common_async_fifo/tb_common_async_fifo.sv
