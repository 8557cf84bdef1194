// Sources of the adapter loopback tests: the adapter unit with its bound checkers, the shared
// test utilities and the loopback bench.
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
+incdir+dv/tests/adapter_common
dv/tests/adapter_common/tb_lb_side_if.sv
dv/tests/adapter_common/tb_lb_pkg.sv
dv/tests/adapter_common/tb_lb_bench.sv
