// AXI4 and AXI4-Stream verification agents and protocol checkers; paths from the repository
// root. Needs nothing from rtl/ except, for the connection modules, rtl/if/if.f.
+incdir+dv/agents/axi
dv/agents/axi/dnb_axi_vif.sv
dv/agents/axi/dnb_axis_vif.sv
dv/agents/axi/dnb_axi_vif_conn_mgr.sv
dv/agents/axi/dnb_axi_vif_conn_sub.sv
dv/agents/axi/dnb_axis_vif_conn_src.sv
dv/agents/axi/dnb_axis_vif_conn_dst.sv
dv/agents/axi/dnb_axi_agent_pkg.sv
dv/agents/axi/dnb_axi_chk.sv
dv/agents/axi/dnb_axis_chk.sv
dv/agents/axi/dnb_axi_vif_chk.sv
dv/agents/axi/dnb_axis_vif_chk.sv
