-f dv/tests/adapter_common/lb_files.f
dv/tests/adapter_loopback_bbdfe/tb_adapter_loopback_bbdfe.sv
