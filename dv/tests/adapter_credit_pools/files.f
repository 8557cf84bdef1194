-f dv/tests/adapter_common/lb_files.f
dv/tests/adapter_credit_pools/tb_adapter_credit_pools.sv
