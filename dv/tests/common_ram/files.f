-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f dv/chk/tech/tech_chk.f
dv/tests/common_ram/tb_ram_1p_bench.sv
dv/tests/common_ram/tb_ram_2p_bench.sv
dv/tests/common_ram/tb_common_ram.sv
