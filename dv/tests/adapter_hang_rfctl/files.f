-f dv/tests/adapter_common/hang_files.f
dv/tests/adapter_hang_rfctl/tb_adapter_hang_rfctl.sv
