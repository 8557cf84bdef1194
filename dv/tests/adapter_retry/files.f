-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f dv/chk/tech/tech_chk.f
-f rtl/common/common.f
-f dv/chk/common/common_chk.f
-f rtl/adapter/adapter.f
-f dv/chk/adapter/adapter_chk.f
+incdir+dv/tests/adapter_crc
dv/tests/adapter_crc/tb_crc_pkg.sv
+incdir+dv/tests/adapter_retry
dv/tests/adapter_retry/tb_retry_side_if.sv
dv/tests/adapter_retry/tb_retry_pkg.sv
dv/tests/adapter_retry/tb_retry_bench.sv
dv/tests/adapter_retry/tb_adapter_retry.sv
