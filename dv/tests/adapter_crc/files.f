-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f rtl/common/common.f
rtl/adapter/dnb_crc_core.sv
rtl/adapter/dnb_crc_gen.sv
rtl/adapter/dnb_crc_check.sv
+incdir+dv/tests/adapter_crc
dv/tests/adapter_crc/tb_crc_pkg.sv
dv/tests/adapter_crc/tb_crc_bench.sv
dv/tests/adapter_crc/tb_adapter_crc.sv
