-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f dv/chk/tech/tech_chk.f
-f rtl/common/common.f
-f dv/chk/common/common_chk.f
dv/tests/common_credit_counter/tb_credit_counter_bench.sv
dv/tests/common_credit_counter/tb_common_credit_counter.sv
