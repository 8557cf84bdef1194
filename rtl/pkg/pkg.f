rtl/pkg/dnb_cfg_pkg.sv
rtl/pkg/dnb_pkg.sv
rtl/pkg/dnb_cfg_check.sv
