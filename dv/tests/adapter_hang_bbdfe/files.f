-f dv/tests/adapter_common/hang_files.f
dv/tests/adapter_hang_bbdfe/tb_adapter_hang_bbdfe.sv
