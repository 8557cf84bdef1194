// Test utilities shared by the self-checking tests.
// dnb_dv_report: check and error counts with the final verdict (dnb_dv_report.svh).
// The cycle watchdog is the module dnb_dv_watchdog.
package dnb_dv_pkg;

  `include "dnb_dv_report.svh"

endpackage
