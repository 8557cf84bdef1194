// Top-level run with RAM read ports that drive X after a cycle without a read (the platform's
// register-file model), and the wrappers' read-data hold registers on.
+define+DNB_MACRO_X_UNREAD
+define+DNB_RAM_READ_HOLD
-f rtl/dnb_rtl.f
-f dv/chk/dnb_chk.f
-f dv/common/dnb_dv.f
-f dv/agents/axi/axi_agents.f
-f dv/models/fe/dnb_fe.f
-f dv/env/env.f
