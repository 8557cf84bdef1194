// Design, checkers, agents and shared bench of the protocol layer tests; paths from the
// repository root. Each prot_* test's files.f includes this list, then its own top.
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/prot_tx/prot_tx.f
-f rtl/prot_trk/prot_trk.f
-f rtl/prot_rx/prot_rx.f
-f dv/chk/tech/tech_chk.f
-f dv/chk/common/common_chk.f
-f dv/chk/prot_tx/prot_tx_chk.f
-f dv/chk/prot_trk/prot_trk_chk.f
-f dv/chk/prot_rx/prot_rx_chk.f
-f dv/agents/axi/axi_agents.f
+incdir+dv/tests/prot_common
dv/tests/prot_common/tb_prot_pkg.sv
dv/tests/prot_common/tb_prot_fdi_loop.sv
dv/tests/prot_common/tb_prot_die.sv
dv/tests/prot_common/tb_prot_bench.sv
