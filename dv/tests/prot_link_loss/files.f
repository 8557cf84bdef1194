-f dv/tests/prot_common/prot_common.f
dv/tests/prot_link_loss/tb_prot_link_loss.sv
