// dnb_reg_pkg: register verification: the APB4 requester, the IP-XACT description reader
// (registers and fields of the XML that PeakRDL generates) and the register map checks.
package dnb_reg_pkg;
  `include "dnb_apb_master.svh"
  `include "dnb_ipxact_field.svh"
  `include "dnb_ipxact_reg.svh"
  `include "dnb_ipxact_map.svh"
  `include "dnb_reg_map_check.svh"
endpackage
