rtl/regs/dnb_regs_map_pkg.sv
rtl/regs/dnb_regs_pkg.sv
rtl/regs/dnb_regs_file.sv
rtl/regs/dnb_regs_apb.sv
rtl/regs/dnb_regs_remote.sv
rtl/regs/dnb_regs.sv
