// tb_prot_lead_pkg: classes of the lead-item protocol test (dv/tests/prot_lead_items): the
// implied-strobe model and the FDI item monitor.
package tb_prot_lead_pkg;
  import dnb_dv_pkg::*;
  import dnb_axi_agent_pkg::*;

  `include "tb_lead_strb.svh"
  `include "tb_lead_fdi_mon.svh"
endpackage
