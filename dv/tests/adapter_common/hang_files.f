// Sources of the adapter hang tests: the loopback bench's sources, then the hang package and
// bench.
-f dv/tests/adapter_common/lb_files.f
dv/tests/adapter_common/tb_lb_probe_if.sv
dv/tests/adapter_common/tb_lb_hang_pkg.sv
dv/tests/adapter_common/tb_lb_hang_bench.sv
