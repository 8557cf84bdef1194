-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f dv/chk/tech/tech_chk.f
-f rtl/common/common.f
-f dv/chk/common/common_chk.f
dv/tests/common_wrr_arbiter/tb_wrr_arbiter_bench.sv
dv/tests/common_wrr_arbiter/tb_common_wrr_arbiter.sv
