-f dv/tests/prot_common/prot_common.f
dv/tests/prot_stream_loss/tb_prot_stream_loss.sv
