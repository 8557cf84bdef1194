-f dv/tests/ltsm_common/ltsm_common.f
dv/tests/ltsm_rfctl/tb_ltsm_rfctl.sv
