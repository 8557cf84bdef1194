-f dv/tests/prot_common/prot_common.f
dv/tests/prot_loopback/tb_prot_loopback.sv
