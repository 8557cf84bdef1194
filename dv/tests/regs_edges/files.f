-f rtl/dnb_rtl.f
-f dv/chk/dnb_chk.f
-f dv/common/dnb_dv.f
+incdir+dv/env
dv/env/dnb_apb_vif.sv
dv/env/dnb_reg_pkg.sv
dv/tests/regs_edges/tb_regs_edges.sv
