-f dv/tests/adapter_common/lb_files.f
dv/tests/adapter_loopback_rfctl/tb_adapter_loopback_rfctl.sv
