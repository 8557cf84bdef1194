-f dv/tests/prot_common/prot_common.f
dv/tests/prot_bready_hold/tb_prot_bready_hold.sv
