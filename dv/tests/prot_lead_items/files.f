// Lead-item protocol test: the protocol benches' common parts, the FDI protocol checker of the
// end-to-end environment, this test's classes and its top; paths from the repository root.
-f dv/tests/prot_common/prot_common.f
dv/env/dnb_fdi_chk.sv
+incdir+dv/tests/prot_lead_items
dv/tests/prot_lead_items/tb_prot_lead_pkg.sv
dv/tests/prot_lead_items/tb_prot_lead_items.sv
