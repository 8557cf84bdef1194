-f dv/tests/prot_common/prot_common.f
dv/tests/prot_stale_rsp/tb_prot_stale_rsp.sv
