-f dv/tests/ltsm_common/ltsm_common.f
dv/tests/ltsm_bbdfe/tb_ltsm_bbdfe.sv
