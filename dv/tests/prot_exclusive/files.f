-f dv/tests/prot_common/prot_common.f
dv/tests/prot_exclusive/tb_prot_exclusive.sv
