// End-to-end environment (dv/env), test bench only; paths from the repository root. Needs
// rtl/dnb_rtl.f, dv/chk/dnb_chk.f, dv/common/dnb_dv.f, dv/agents/axi/axi_agents.f and
// dv/models/fe/dnb_fe.f first.
+incdir+dv/env
dv/env/dnb_apb_vif.sv
dv/env/dnb_e2e_ctrl_if.sv
dv/env/dnb_e2e_probe_if.sv
dv/env/dnb_e2e_flit_pkg.sv
dv/env/dnb_e2e_inject_pkg.sv
dv/env/dnb_e2e_corrupt_pkg.sv
dv/env/dnb_e2e_flit_mon.sv
dv/env/dnb_e2e_retry_mon.sv
dv/env/dnb_e2e_rdi_rewrite.sv
dv/env/dnb_e2e_rdi_corrupt.sv
dv/env/dnb_reg_pkg.sv
dv/env/dnb_env_pkg.sv
dv/env/dnb_fdi_chk.sv
dv/env/dnb_env_bind.sv
dv/env/tb_top_e2e.sv
