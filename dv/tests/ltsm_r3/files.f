-f dv/tests/ltsm_common/ltsm_common.f
dv/tests/ltsm_common/tb_ltsm.sv
