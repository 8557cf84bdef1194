// Shared test utilities: the report/check package and the cycle watchdog.
+incdir+dv/common
dv/common/dnb_spec_consts_pkg.sv
dv/common/dnb_dv_pkg.sv
dv/common/dnb_dv_watchdog.sv
