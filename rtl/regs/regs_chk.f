rtl/regs/dnb_regs_chk.sv
rtl/regs/dnb_regs_bind.sv
