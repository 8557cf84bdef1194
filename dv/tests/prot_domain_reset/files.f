-f dv/tests/prot_common/prot_common.f
dv/tests/prot_domain_reset/tb_prot_domain_reset.sv
