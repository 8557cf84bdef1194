dv/chk/regs/dnb_regs_chk.sv
dv/chk/regs/dnb_regs_file_chk.sv
dv/chk/regs/dnb_regs_bind.sv
