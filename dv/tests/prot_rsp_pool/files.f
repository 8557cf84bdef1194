-f dv/tests/prot_common/prot_common.f
dv/tests/prot_rsp_pool/tb_prot_rsp_pool.sv
