-f rtl/dnb_rtl.f
-f dv/chk/dnb_chk.f
-f dv/common/dnb_dv.f
-f dv/agents/axi/axi_agents.f
-f dv/models/fe/dnb_fe.f
-f dv/env/env.f
